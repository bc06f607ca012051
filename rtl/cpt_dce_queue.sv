// Four-entry command request queue with flush

`include "cpt_assert.svh"

module cpt_dce_queue
  import cpt_pkg::*;
  import cpt_dce_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     push_i,
    input  dce_req_t data_i,
    output logic     full_o,
    input  logic     pop_i,
    output dce_req_t head_o,
    input  logic     flush_i
);

  dce_req_t [QueueDepth-1:0] entry_q;
  logic     [ QueuePtrW-1:0] wr_ptr_q;
  logic     [ QueuePtrW-1:0] rd_ptr_q;
  logic     [ QueueCntW-1:0] count_q;
  logic                      empty;
  logic                      push;
  logic                      pop;

  assign empty = (count_q == '0);
  assign full_o = (count_q == QueueCntW'(QueueDepth));
  assign push = push_i && !flush_i;
  assign pop = pop_i && !flush_i && !empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + QueueCntW'(push) - QueueCntW'(pop);
    end
  end

  // Payload needs no reset; valid comes from the count
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[wr_ptr_q] <= data_i;
    end
  end

  always_comb begin
    head_o = entry_q[rd_ptr_q];
    head_o.valid = !empty;
  end

  `CPT_ASSERT(NoOverflow, push_i |-> !full_o)
  `CPT_ASSERT(NoUnderflow, pop_i |-> !empty)
  `CPT_ASSERT(PushToEmptyIsHead, push && empty |=> head_o == $past(data_i))
  `CPT_ASSERT(HeadHeldUntilPop, !empty && !pop && !flush_i |=> $stable(head_o))
  `CPT_ASSERT_KNOWN(HeadKnown, head_o.valid)
  `CPT_COVER(QueueFull, full_o)

endmodule
