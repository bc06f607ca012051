// Command spacing counter: done is low for value cycles after a load

`include "cpt_assert.svh"

module cpt_dce_timer #(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             load_i,
    input  logic [Width-1:0] value_i,
    output logic             done_o
);

  logic [Width-1:0] count_d;
  logic [Width-1:0] count_q;
  logic             done_q;

  // A value of 0 or 1 lets the next command go in the following cycle
  always_comb begin
    if (load_i) begin
      count_d = (value_i == '0) ? '0 : value_i - 1'b1;
    end else if (count_q != '0) begin
      count_d = count_q - 1'b1;
    end else begin
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      done_q  <= 1'b1;
    end else begin
      count_q <= count_d;
      done_q  <= (count_d == '0);
    end
  end

  assign done_o = done_q;

  `CPT_ASSERT(DoneMatchesCount, done_q == (count_q == '0))

endmodule
