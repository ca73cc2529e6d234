// Register block checker
module amv_regs_checker #(
    parameter int IRQ_W = 11,
    parameter int ILLEGAL_BIT = 10,
    parameter int INFO_W = 24,
    parameter int ILLEGAL_INFO_W = 8,
    parameter int SET_W = 992
) (
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic [31:0] apb_prdata,
    input logic irq,
    input logic [IRQ_W-1:0] irq_status_q,
    input logic [IRQ_W-1:0] irq_enable_q,
    input logic [IRQ_W-1:0] irq_event,
    input logic [ILLEGAL_INFO_W-1:0] axi_illegal_info,
    input logic [INFO_W-1:0] error_info_q,
    input logic slot_start,
    input logic shadow_write,
    input logic commit_write,
    input logic [SET_W-1:0] shadow_q,
    input logic [SET_W-1:0] context_q,
    input logic enable_q,
    input logic [31:12] scratch_lo_q,
    input logic [7:0] scratch_hi_q,
    input logic prog_wr_en,
    input logic [2:0] queue_level,
    input logic pending_q
);

  // No response while the core is in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_pready_in_reset :
      assert (apb_pready !== 1'b1)
      else $error("amv_regs: pready high during reset");
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB response
  a_pready_in_access :
  assert property (apb_pready |-> apb_psel && apb_penable);
  a_pready_one_cycle :
  assert property (apb_pready |=> !apb_pready);
  a_error_with_ready :
  assert property (apb_pslverr |-> apb_pready);
  a_data_with_ready :
  assert property (!apb_pready |-> apb_prdata == 32'd0);
  a_error_data_zero :
  assert property (apb_pslverr |-> apb_prdata == 32'd0);

  // Interrupt output follows the enabled status bits
  a_irq_level :
  assert property (irq == |(irq_status_q & irq_enable_q));

  // Configuration held while enabled
  a_scratch_held :
  assert property (enable_q |=> $stable(scratch_lo_q) && $stable(scratch_hi_q));
  a_program_held :
  assert property (enable_q |=> !prog_wr_en);

  // Descriptor queue never overfills
  a_queue_level :
  assert property (queue_level <= 3'd4);

  // ERROR_INFO keeps the last illegal-request report
  a_illegal_info_load :
  assert property (irq_event[ILLEGAL_BIT] |=> error_info_q[INFO_W-1-:ILLEGAL_INFO_W] == $past(
      axi_illegal_info
  ));
  a_illegal_info_held :
  assert property (!irq_event[ILLEGAL_BIT] |=> $stable(error_info_q[INFO_W-1-:ILLEGAL_INFO_W]));

  // A slot start with the commit pending copies the shadow set as it was before a same-cycle write
  a_commit_copy :
  assert property (slot_start && pending_q |=> context_q == $past(
      shadow_q
  ) && (!pending_q || $past(
      commit_write
  )));
  a_no_commit_keeps :
  assert property (slot_start && !pending_q |=> $stable(context_q));
  a_context_only_at_start :
  assert property (!slot_start |=> $stable(context_q));

  // A shadow write withdraws a commit that the slot start has not taken
  a_shadow_write_withdraws :
  assert property (shadow_write && !commit_write |=> !pending_q);

  c_commit_pending :
  cover property (pending_q);

endmodule
