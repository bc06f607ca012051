// Redirect CAM: two 16-entry banks in flops, one active and one shadow.
// Firmware writes only the shadow bank. Every sequencer candidate address is
// looked up in the active bank in parallel, and because verification allows
// no two valid entries with one ROM address, a hit is the OR of the masked
// entries rather than a priority encoder.

`include "cpt_assert.svh"

module cpt_patch_cam
  import cpt_pkg::*;
  import cpt_patch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic active_i,
    input logic redirect_en_i,

    // Shadow write from the register window
    input logic               wr_en_i,
    input logic [CamIdxW-1:0] wr_index_i,
    input logic               wr_high_i,
    input logic [       31:0] wr_data_i,

    output cam_entry_t [CamEntries-1:0] shadow_o,

    // Lookup
    input  logic        [NumCand-1:0][RomAw-1:0] key_i,
    output cam_result_t [NumCand-1:0]            result_o
);

  localparam int unsigned CamBanks = 2;

  cam_entry_t [  CamBanks-1:0][CamEntries-1:0] cam_q;
  cam_entry_t [CamEntries-1:0]                 active_entries;
  logic       [CamEntries-1:0]                 entry_live;
  logic       [   NumCand-1:0][CamEntries-1:0] match;
  logic                                        shadow;

  // The register words carry unused bits that are never stored
  /* verilator lint_off UNUSEDSIGNAL */
  cam_lo_t                                     wr_lo;
  cam_hi_t                                     wr_hi;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shadow = !active_i;
  assign wr_lo  = cam_lo_t'(wr_data_i);
  assign wr_hi  = cam_hi_t'(wr_data_i);

  // Shadow write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cam_q <= '0;
    end else if (wr_en_i) begin
      if (wr_high_i) begin
        cam_q[shadow][wr_index_i].blk_offset <= wr_hi.blk_offset;
        cam_q[shadow][wr_index_i].src_sig <= wr_hi.src_sig;
      end else begin
        cam_q[shadow][wr_index_i].valid <= wr_lo.valid;
        cam_q[shadow][wr_index_i].rom_addr <= wr_lo.rom_addr;
        cam_q[shadow][wr_index_i].ovl_offset <= wr_lo.ovl_offset;
      end
    end
  end

  assign shadow_o = cam_q[shadow];

  // Bank select and enable come from flops, so only the compare and the OR
  // sit behind the keys.
  assign active_entries = cam_q[active_i];

  for (genvar e = 0; e < CamEntries; e++) begin : g_live
    assign entry_live[e] = active_entries[e].valid && redirect_en_i;
  end

  // Lookup
  always_comb begin
    match = '0;
    result_o = '0;
    for (int unsigned c = 0; c < NumCand; c++) begin
      for (int unsigned e = 0; e < CamEntries; e++) begin
        match[c][e] = entry_live[e] && (active_entries[e].rom_addr == key_i[c]);
        result_o[c].ovl_offset |= active_entries[e].ovl_offset & {OvlAw{match[c][e]}};
        result_o[c].blk_offset |= active_entries[e].blk_offset & {BlkOffW{match[c][e]}};
        result_o[c].src_sig |= active_entries[e].src_sig & {SigW{match[c][e]}};
      end
      result_o[c].hit = |match[c];
    end
  end

  for (genvar c = 0; c < NumCand; c++) begin : g_unique
    `CPT_ASSERT(UniqueHit, $isunknown(key_i[c]) || $onehot0(match[c]))
  end

  `CPT_ASSERT_KNOWN(WriteKnown, wr_en_i)

  for (genvar b = 0; b < CamBanks; b++) begin : g_bank_kept
    `CPT_ASSERT(ActiveBankKept, active_i == 1'(b) |=> $stable(cam_q[b]))
  end

endmodule
