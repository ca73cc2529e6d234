// Render lattice tables
module amv_ewa_lattice (
    clk,
    rst_n,
    lat_frame_start,
    lat_step_a,
    lat_step_b,
    lat_views,
    lat_ready,
    lat_inverse,
    lat_row_step,
    lat_candidates
);

  `include "amv_regs.vh"
  `include "amv_render.vh"

  input wire clk;
  input wire rst_n;
  input wire lat_frame_start;
  input wire [AMV_LATTICE_FIELD_W-1:0] lat_step_a;
  input wire [AMV_LATTICE_FIELD_W-1:0] lat_step_b;
  input wire [AMV_LATTICE_FIELD_W-1:0] lat_views;
  output wire lat_ready;
  output reg [AMV_LAT_INVERSE_W-1:0] lat_inverse;
  output reg [AMV_LAT_ROW_STEP_W-1:0] lat_row_step;
  output reg [AMV_LAT_CANDIDATES_W-1:0] lat_candidates;

  localparam integer FIELD_W = AMV_LATTICE_FIELD_W;
  localparam integer STEP_W = 6;
  localparam integer CANDIDATES_MAX = 24;
  localparam [5:0] CAND_LAST = 6'd23;
  localparam [5:0] ROW_STEPS = 6'd15;
  localparam [5:0] STEP_LAST = 6'd46;

  localparam [1:0] STATE_READY = 2'd0;
  localparam [1:0] STATE_REDUCE = 2'd1;
  localparam [1:0] STATE_TABLE = 2'd2;
  localparam [1:0] STATE_IDLE = 2'd3;

  reg  [        1:0] state;
  reg  [FIELD_W-1:0] step_a;
  reg  [FIELD_W-1:0] step_b;
  reg  [FIELD_W-1:0] views;
  reg  [FIELD_W-1:0] residue_a;
  reg  [FIELD_W-1:0] residue_b;
  reg  [FIELD_W-1:0] count_rem;
  reg  [        5:0] count_quot;
  reg  [ STEP_W-1:0] step;

  wire [  FIELD_W:0] next_a;
  wire [  FIELD_W:0] next_b;
  wire [        4:0] candidates;

  assign lat_ready = (state == STATE_READY);

  // Step the view residues of A d and B l
  assign next_a = {1'b0, residue_a} + {1'b0, step_a};
  assign next_b = {1'b0, residue_b} + {1'b0, step_b};

  // Count candidates per row
  assign candidates = (count_quot >= CAND_LAST) ? CANDIDATES_MAX[4:0] : count_quot[4:0] + 5'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= STATE_IDLE;
      step_a         <= {FIELD_W{1'b0}};
      step_b         <= {FIELD_W{1'b0}};
      views          <= {FIELD_W{1'b0}};
      residue_a      <= {FIELD_W{1'b0}};
      residue_b      <= {FIELD_W{1'b0}};
      count_rem      <= {FIELD_W{1'b0}};
      count_quot     <= 6'd0;
      step           <= {STEP_W{1'b0}};
      lat_inverse    <= 36'd0;
      lat_row_step   <= 60'd0;
      lat_candidates <= 120'd0;
    end else if (lat_frame_start) begin
      state  <= STATE_REDUCE;
      step_a <= lat_step_a;
      step_b <= lat_step_b;
      views  <= lat_views;
    end else begin
      case (state)

        // Reduce A and B below N by repeated subtraction
        STATE_REDUCE: begin
          if (views == {FIELD_W{1'b0}}) begin
            state <= STATE_READY;
          end else if (step_a >= views || step_b >= views) begin
            if (step_a >= views) begin
              step_a <= step_a - views;
            end
            if (step_b >= views) begin
              step_b <= step_b - views;
            end
          end else begin
            state      <= STATE_TABLE;
            residue_a  <= {FIELD_W{1'b0}};
            residue_b  <= {FIELD_W{1'b0}};
            count_rem  <= {FIELD_W{1'b0}};
            count_quot <= 6'd0;
            step       <= {STEP_W{1'b0}};
          end
        end

        // Fill the tables, one step a cycle
        STATE_TABLE: begin
          if (step < {2'b00, views}) begin
            lat_inverse[residue_a*FIELD_W+:FIELD_W] <= step[FIELD_W-1:0];
          end
          if (step < ROW_STEPS) begin
            lat_row_step[step*FIELD_W+:FIELD_W] <= residue_b;
          end
          if (!step[0]) begin
            lat_candidates[step[STEP_W-1:1]*5+:5] <= candidates;
          end
          residue_a <= (next_a >= {1'b0, views}) ? next_a[FIELD_W-1:0] - views : next_a[FIELD_W-1:0];
          residue_b <= (next_b >= {1'b0, views}) ? next_b[FIELD_W-1:0] - views : next_b[FIELD_W-1:0];
          if (count_rem + 1'b1 == views) begin
            count_rem  <= {FIELD_W{1'b0}};
            count_quot <= count_quot + 6'd1;
          end else begin
            count_rem <= count_rem + 1'b1;
          end
          step <= step + 1'b1;
          if (step == STEP_LAST) begin
            state <= STATE_READY;
          end
        end

        default: begin
        end
      endcase
    end
  end

endmodule
