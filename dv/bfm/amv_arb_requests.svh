// Arbiter test requests and reports

// Included in the module of an arbiter testbench, after its declarations of ADDR_W, LEN_W, ID_W,
// CHECK_W, clk, rst_n, len_max, errors and the arbiter's illegal_valid, illegal_client and
// illegal_check, and ahead of its own uses of burst_t.

typedef struct {
  logic [ADDR_W-1:0] addr;
  logic [LEN_W-1:0]  len;
  logic [ID_W-1:0]   id;
  bit                local_answer;
} burst_t;

typedef struct {
  int                 client;
  logic [CHECK_W-1:0] check;
} report_t;

// Illegal requests taken by the arbiter and not yet reported
report_t reports[$];

// Legal burst inside one 4 KB page
function automatic burst_t random_burst(int client);
  burst_t burst;
  int     len;
  int     first_beat;
  len = $urandom_range(len_max);
  first_beat = $urandom_range(127 - len);
  burst.len = LEN_W'(len);
  burst.addr = {8'(client), 20'($urandom), 7'(first_beat), 5'd0};
  burst.id = ID_W'(client);
  burst.local_answer = 0;
  return burst;
endfunction

// Illegal burst that fails exactly the checks in the mask: bit 0 alignment, bit 1 length, bit 2 page
function automatic burst_t illegal_burst(int client, logic [CHECK_W-1:0] check);
  burst_t burst;
  int     len;
  int     first_beat;
  len = check[1] ?
      16 + $urandom_range(24) : (check[2] ? 1 + $urandom_range(14) : $urandom_range(15));
  first_beat = check[2] ? 128 - len + $urandom_range(len - 1) : $urandom_range(127 - len);
  burst.len = LEN_W'(len);
  burst.addr = {
    8'(client), 20'($urandom), 7'(first_beat), 5'(check[0] ? $urandom_range(1, 31) : 0)
  };
  burst.id = ID_W'(client);
  burst.local_answer = 1;
  return burst;
endfunction

// Failed checks of a request, from the burst rules: alignment, length, page
function automatic logic [CHECK_W-1:0] expected_checks(logic [ADDR_W-1:0] addr,
                                                       logic [LEN_W-1:0] len);
  int first_beat;
  first_beat = int'(addr[11:5]);
  return {first_beat + int'(len) > 127, len > 15, addr[4:0] != 0};
endfunction

// Each illegal request is reported once, in grant order, with its client and failed checks
always @(posedge clk) begin
  if (!rst_n) begin
    reports.delete();
  end else if (illegal_valid) begin
    if (reports.size() == 0) begin
      errors++;
      $display("illegal request reported with none taken");
    end else begin
      if (int'(illegal_client) != reports[0].client || illegal_check !== reports[0].check) begin
        errors++;
        $display("report client %0d checks %b, expected client %0d checks %b", illegal_client,
                 illegal_check, reports[0].client, reports[0].check);
      end
      void'(reports.pop_front());
    end
  end
end
