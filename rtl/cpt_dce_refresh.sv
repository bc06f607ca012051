// Refresh timer, refresh hold and owed-refresh count.
// While the block owns the bus, a refresh falls due every tREFI from the grant,
// and a training grant owes one at once. The issue stage pays owed refreshes
// whenever the hold is clear. While the hold is set they accumulate up to
// MaxOwed, and one more is an error.

`include "cpt_assert.svh"

module cpt_dce_refresh
  import cpt_pkg::*;
  import cpt_dce_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // The configuration also carries fields of other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  dce_cfg_t             cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 own_i,
    input  logic                 grant_i,
    input  logic                 grant_training_i,
    input  logic                 release_i,
    input  logic                 hold_set_i,
    input  logic                 hold_clr_i,
    input  logic                 ref_req_i,
    input  logic                 ref_done_i,
    output logic                 hold_o,
    output logic     [OwedW-1:0] owed_o,
    output logic                 owed_evt_o,
    output logic                 ref_err_o
);

  logic [     15:0] refi_count_q;
  logic             refi_tick;
  logic             hold_q;
  logic [OwedW-1:0] owed_q;
  logic [OwedW-1:0] owed_d;
  logic [  OwedW:0] owed_sum;
  logic             overflow;
  logic             owed_evt_q;
  logic             ref_err_q;

  // tREFI interval
  assign refi_tick = own_i && !grant_i && (refi_count_q <= 16'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refi_count_q <= '0;
    end else if (grant_i || refi_tick) begin
      refi_count_q <= cfg_i.t_refi;
    end else if (own_i) begin
      refi_count_q <= refi_count_q - 1'b1;
    end
  end

  // Owed count; a due refresh and an explicit REF can arrive together
  assign owed_sum = {1'b0, owed_q} + (OwedW + 1)'(refi_tick) + (OwedW + 1)'(ref_req_i) -
                    (OwedW + 1)'(ref_done_i);
  assign overflow = (owed_sum > (OwedW + 1)'(MaxOwed));

  always_comb begin
    if (release_i) begin
      owed_d = '0;
    end else if (grant_i) begin
      owed_d = OwedW'(grant_training_i);
    end else if (overflow) begin
      owed_d = OwedW'(MaxOwed);
    end else begin
      owed_d = owed_sum[OwedW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      hold_q <= 1'b0;
      owed_evt_q <= 1'b0;
      ref_err_q <= 1'b0;
    end else begin
      owed_q <= owed_d;
      if (release_i || hold_clr_i) begin
        hold_q <= 1'b0;
      end else if (hold_set_i) begin
        hold_q <= 1'b1;
      end
      owed_evt_q <= hold_q && (cfg_i.ref_owed_limit != '0) &&
                    (owed_q < cfg_i.ref_owed_limit) && (owed_d >= cfg_i.ref_owed_limit);
      ref_err_q <= overflow && !release_i && !grant_i;
    end
  end

  assign hold_o = hold_q;
  assign owed_o = owed_q;
  assign owed_evt_o = owed_evt_q;
  assign ref_err_o = ref_err_q;

  `CPT_ASSERT(OwedBounded, owed_q <= OwedW'(MaxOwed))
  `CPT_ASSERT(NoPaymentWhenNoneOwed, ref_done_i |-> (owed_q != '0))
  `CPT_ASSERT(HoldOpsExclusive, !(hold_set_i && hold_clr_i))
  `CPT_COVER(NinthOwed, overflow && hold_q)

endmodule
