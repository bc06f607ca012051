// Reset control for the block and PHY reset domains.
// The PHY reset is asserted asynchronously and released through a synchronizer.
// The block reset is asserted and released synchronously: its request passes a
// synchronizer clocked on the PHY domain, the context guard isolates the PHY
// settings as soon as the request arrives and restores them on the next edge,
// and the block logic enters reset one cycle after that. Power-on (PHY reset)
// still resets everything at once.

module cpt_rst_ctrl (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic phy_rst_ni,
    output logic phy_rst_no,
    output logic blk_iso_o,
    output logic blk_rst_no
);

  logic blk_req_n;
  logic blk_req_n_q;
  logic blk_rst_n_q;

  cpt_rst_sync u_phy_sync (
      .clk_i (clk_i),
      .rst_ni(phy_rst_ni),
      .rst_no(phy_rst_no)
  );

  // Block reset request, synchronous in both directions
  cpt_sync u_blk_sync (
      .clk_i (clk_i),
      .rst_ni(phy_rst_no),
      .d_i   (rst_ni),
      .q_o   (blk_req_n)
  );

  // The block reset trails the isolation by two cycles on assertion, so the
  // guard's restore lands one cycle before any block flop is cleared
  always_ff @(posedge clk_i or negedge phy_rst_no) begin
    if (!phy_rst_no) begin
      blk_req_n_q <= 1'b0;
      blk_rst_n_q <= 1'b0;
    end else begin
      blk_req_n_q <= blk_req_n;
      blk_rst_n_q <= blk_req_n_q;
    end
  end

  assign blk_iso_o  = !blk_req_n;
  assign blk_rst_no = blk_rst_n_q;

endmodule
