// Sequencer fetch: next-PC selection through the redirect CAM, the registered
// fetch address, and the word slot that feeds decode. Every next-PC candidate
// is looked up in parallel, so the branch decision only picks one of four
// resolved addresses. The ROM and overlay return data one cycle after the
// address. When decode cannot take that word it is dropped and fetched again,
// and the word already in decode is kept in a hold register.

module cpt_seq_fetch
  import cpt_pkg::*;
  import cpt_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control from execute and the top of the sequencer
    input  logic           vector_i,
    input  logic           redirect_i,
    input  logic           redirect_ret_i,
    input  logic [PcW-1:0] target_i,
    input  logic [PcW-1:0] ret_pc_i,
    input  logic           refetch_i,
    input  logic [PcW-1:0] refetch_pc_i,
    input  logic           halt_i,
    input  logic           advance_i,
    output logic           halted_o,

    // ROM and overlay
    output logic             rom_en_o,
    output logic [RomAw-1:0] rom_addr_o,
    input  logic [WordW-1:0] rom_data_i,
    output logic             ovl_en_o,
    output logic [OvlAw-1:0] ovl_addr_o,
    input  logic [WordW-1:0] ovl_data_i,

    // Redirect CAM
    output logic        [NumCand-1:0][RomAw-1:0] cam_key_o,
    input  cam_result_t [NumCand-1:0]            cam_result_i,

    // Decode slot
    output logic                   dec_valid_o,
    output logic       [  PcW-1:0] dec_pc_o,
    output logic       [WordW-1:0] dec_word_o,
    output fetch_tag_t             dec_tag_o
);

  `include "cpt_assert.svh"

  localparam int unsigned CandSeq = 0;
  localparam int unsigned CandTarget = 1;
  localparam int unsigned CandReturn = 2;
  localparam int unsigned CandVector = 3;

  // Fetch register
  logic       [  PcW-1:0] fetch_pc_q;
  logic       [  PcW-1:0] fetch_pc_d;
  fetch_tag_t             fetch_tag_q;
  fetch_tag_t             fetch_tag_d;
  logic                   active_q;
  logic                   active_d;
  region_e                fetch_region;

  // Decode slot
  logic                   slot_valid_q;
  logic       [  PcW-1:0] slot_pc_q;
  fetch_tag_t             slot_tag_q;
  region_e                slot_region_q;
  logic                   slot_held_q;
  logic       [WordW-1:0] slot_word_q;

  logic                   flush;
  logic                   accept;

  assign flush  = vector_i || redirect_i || refetch_i || halt_i;
  assign accept = !slot_valid_q || advance_i;

  // ---------------------------------------------------------------------------
  // Candidates and CAM
  // ---------------------------------------------------------------------------

  logic [NumCand-1:0][PcW-1:0] cand;
  logic [NumCand-1:0][PcW-1:0] resolved;
  fetch_tag_t [NumCand-1:0]    cand_tag;

  // After a bank swap the sequential candidate restarts behind the waiting
  // instruction, so the swap needs no lookup port of its own.
  assign cand[CandSeq] = (refetch_i ? refetch_pc_i : fetch_pc_q) + PcW'(1);
  assign cand[CandTarget] = target_i;
  assign cand[CandReturn] = ret_pc_i;
  assign cand[CandVector] = RecoveryVector;

  for (genvar i = 0; i < NumCand; i++) begin : g_key
    assign cam_key_o[i] = cand[i][RomAw-1:0];
  end

  // Only ROM addresses redirect
  always_comb begin
    for (int unsigned i = 0; i < NumCand; i++) begin
      logic hit;
      hit = cam_result_i[i].hit && (pc_region(cand[i]) == RegionRom);
      resolved[i] = hit ? (OvlBase | PcW'(cam_result_i[i].ovl_offset)) : cand[i];
      cand_tag[i] = '{
          redirect: hit && (cam_result_i[i].blk_offset != '0),
          offset: cam_result_i[i].blk_offset,
          sig: cam_result_i[i].src_sig
      };
      if (!cand_tag[i].redirect) begin
        cand_tag[i] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next fetch address
  // ---------------------------------------------------------------------------

  always_comb begin
    fetch_pc_d = fetch_pc_q;
    fetch_tag_d = fetch_tag_q;
    active_d = active_q;
    if (vector_i) begin
      fetch_pc_d = resolved[CandVector];
      fetch_tag_d = cand_tag[CandVector];
      active_d = 1'b1;
    end else if (halt_i) begin
      active_d = 1'b0;
    end else if (redirect_i && redirect_ret_i) begin
      fetch_pc_d  = resolved[CandReturn];
      fetch_tag_d = cand_tag[CandReturn];
    end else if (redirect_i) begin
      fetch_pc_d  = resolved[CandTarget];
      fetch_tag_d = cand_tag[CandTarget];
    end else if (refetch_i || accept) begin
      fetch_pc_d  = resolved[CandSeq];
      fetch_tag_d = cand_tag[CandSeq];
    end
  end

  assign fetch_region = pc_region(fetch_pc_q);
  assign rom_en_o = active_q && (fetch_region == RegionRom);
  assign rom_addr_o = fetch_pc_q[RomAw-1:0];
  assign ovl_en_o = active_q && (fetch_region == RegionOvl);
  assign ovl_addr_o = fetch_pc_q[OvlAw-1:0];
  assign halted_o = !active_q;

  // ---------------------------------------------------------------------------
  // Decode slot
  // ---------------------------------------------------------------------------

  // A fetch outside both windows reads as zero, an illegal word, and still
  // reaches the checker with its PC.
  always_comb begin
    unique case (slot_region_q)
      RegionRom: dec_word_o = rom_data_i;
      RegionOvl: dec_word_o = ovl_data_i;
      default:   dec_word_o = '0;
    endcase
    if (slot_held_q) begin
      dec_word_o = slot_word_q;
    end
  end

  assign dec_valid_o = slot_valid_q;
  assign dec_pc_o = slot_pc_q;
  assign dec_tag_o = slot_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_pc_q <= ResetVector;
      fetch_tag_q <= '0;
      active_q <= 1'b1;
      slot_valid_q <= 1'b0;
      slot_pc_q <= '0;
      slot_tag_q <= '0;
      slot_region_q <= RegionRom;
      slot_held_q <= 1'b0;
      slot_word_q <= '0;
    end else begin
      fetch_pc_q <= fetch_pc_d;
      fetch_tag_q <= fetch_tag_d;
      active_q <= active_d;
      if (flush) begin
        slot_valid_q <= 1'b0;
        slot_held_q  <= 1'b0;
      end else if (accept) begin
        slot_valid_q <= active_q;
        slot_pc_q <= fetch_pc_q;
        slot_tag_q <= fetch_tag_q;
        slot_region_q <= fetch_region;
        slot_held_q <= 1'b0;
      end else if (!slot_held_q) begin
        slot_held_q <= 1'b1;
        slot_word_q <= dec_word_o;
      end
    end
  end

  `CPT_ASSERT(AdvanceNeedsWord, advance_i |-> slot_valid_q)
  `CPT_ASSERT(NoFetchWhenHalted, halted_o |-> !(rom_en_o || ovl_en_o || slot_valid_q))
  `CPT_ASSERT(RefetchNotWithBranch, !(redirect_i && refetch_i))
  `CPT_COVER(MidBlockRedirect, accept && !flush && fetch_tag_q.redirect)
  `CPT_COVER(SlotHeld, slot_held_q && slot_valid_q)

endmodule
