// Sequencer register file, 16 x 32, two read ports with write-through

module cpt_seq_rf
  import cpt_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [RegAw-1:0] widx_i,
    input  logic [     31:0] wdata_i,
    input  logic [RegAw-1:0] ra_idx_i,
    input  logic [RegAw-1:0] rb_idx_i,
    output logic [     31:0] ra_data_o,
    output logic [     31:0] rb_data_o
);

  logic [NumRegs-1:0][31:0] regs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= '0;
    end else if (we_i) begin
      regs_q[widx_i] <= wdata_i;
    end
  end

  // The instruction leaving execute writes in the same cycle that decode reads,
  // so its value is forwarded here instead of stalling decode.
  assign ra_data_o = (we_i && (widx_i == ra_idx_i)) ? wdata_i : regs_q[ra_idx_i];
  assign rb_data_o = (we_i && (widx_i == rb_idx_i)) ? wdata_i : regs_q[rb_idx_i];

endmodule
