// Patch verification. After start we stream the shadow image words out of the
// shadow bank and then the 32 CAM words into the CRC, one word per cycle, and
// in parallel walk the 16 CAM entries one per cycle for the offset, duplicate
// and protected-range checks. The result is reported in one done pulse with
// the first failing cause in the order Size, RomId, Version, Offset, DupAddr,
// Protected, Crc.

`include "cpt_assert.svh"

module cpt_patch_verify
  import cpt_pkg::*;
  import cpt_patch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic cancel_i,

    input patch_header_t                  header_i,
    input logic          [          31:0] active_version_i,
    input cam_entry_t    [CamEntries-1:0] entries_i,

    // Shadow bank read port, free unless the register window holds it
    input  logic             port_free_i,
    output logic             ram_en_o,
    output logic [OvlAw-1:0] ram_addr_o,
    input  logic [     31:0] ram_rdata_i,

    output logic                 busy_o,
    output logic                 done_o,
    output logic                 pass_o,
    output patch_reject_e        cause_o,
    output logic          [31:0] crc_o
);

  typedef enum logic [1:0] {
    StreamIdle  = 2'd0,
    StreamImage = 2'd1,
    StreamCam   = 2'd2,
    StreamDrain = 2'd3
  } stream_e;

  localparam int unsigned ImageLenW = OvlAw + 1;
  localparam logic [CamWordIdxW-1:0] LastCamWord = CamWordIdxW'(CamWords - 1);
  localparam logic [CamIdxW-1:0] LastEntry = CamIdxW'(CamEntries - 1);

  // One unsigned compare covers the protected range, also where it starts at 0
  localparam logic [RomAw-1:0] ProtLo = cpt_ucode_pkg::ProtLo;
  localparam logic [RomAw-1:0] ProtSpan = cpt_ucode_pkg::ProtHi - cpt_ucode_pkg::ProtLo;

  // Header checks, taken at start
  logic                         size_ok;
  logic                         size_ok_q;
  logic                         rom_id_ok_q;
  logic                         version_ok_q;
  logic       [  ImageLenW-1:0] image_len_q;
  logic       [      OvlAw-1:0] last_image_q;

  // Word stream
  stream_e                      stream_q;
  stream_e                      stream_d;
  logic       [      OvlAw-1:0] image_index_q;
  logic       [CamWordIdxW-1:0] cam_word_q;
  logic                         issue_image;
  logic                         issue_cam;
  logic                         issue_last;
  cam_entry_t                   cam_entry;
  logic       [           31:0] cam_data;

  // Read data stage
  logic                         read_image_q;
  logic                         read_cam_q;
  logic                         read_last_q;
  logic       [           31:0] read_cam_data_q;

  // CRC input stage
  logic                         feed_valid_q;
  logic                         feed_last_q;
  logic       [           31:0] feed_data_q;
  logic                         crc_done_q;

  // Entry walk
  logic                         walk_q;
  logic       [    CamIdxW-1:0] walk_index_q;
  logic                         probe_valid_q;
  logic       [    CamIdxW-1:0] probe_index_q;
  logic                         probe_entry_q;
  logic       [      RomAw-1:0] probe_addr_q;
  logic       [      OvlAw-1:0] probe_offset_q;
  logic                         walk_done_q;
  logic                         offset_bad_q;
  logic                         dup_q;
  logic                         protected_q;
  logic                         probe_dup;
  logic                         probe_offset_bad;
  logic                         probe_protected;

  logic                         crc_ok;

  assign size_ok = (header_i.words != '0) && (header_i.words <= OvlWords);

  // Header checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_ok_q <= 1'b0;
      rom_id_ok_q <= 1'b0;
      version_ok_q <= 1'b0;
      image_len_q <= '0;
      last_image_q <= '0;
    end else if (start_i) begin
      size_ok_q <= size_ok;
      rom_id_ok_q <= (header_i.rom_id == cpt_ucode_pkg::RomId);
      version_ok_q <= (header_i.version > active_version_i);
      image_len_q <= size_ok ? header_i.words[ImageLenW-1:0] : '0;
      last_image_q <= header_i.words[OvlAw-1:0] - OvlAw'(1);
    end
  end

  // Issue: image words from the RAM, then CAM words from the shadow entries
  always_comb begin
    stream_d = stream_q;
    issue_image = 1'b0;
    issue_cam = 1'b0;
    issue_last = 1'b0;

    unique case (stream_q)
      StreamImage: begin
        issue_image = port_free_i;
        if (port_free_i && (image_index_q == last_image_q)) begin
          stream_d = StreamCam;
        end
      end
      StreamCam: begin
        issue_cam = 1'b1;
        if (cam_word_q == LastCamWord) begin
          issue_last = 1'b1;
          stream_d   = StreamDrain;
        end
      end
      StreamDrain: begin
        if (crc_done_q) begin
          stream_d = StreamIdle;
        end
      end
      StreamIdle: ;
    endcase

    if (start_i) begin
      stream_d = size_ok ? StreamImage : StreamCam;
    end
    if (cancel_i) begin
      stream_d = StreamIdle;
    end
  end

  assign cam_entry = entries_i[cam_word_q[CamWordIdxW-1:1]];
  assign cam_data  = cam_word_q[0] ? cam_hi_word(cam_entry) : cam_lo_word(cam_entry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= StreamIdle;
      image_index_q <= '0;
      cam_word_q <= '0;
    end else begin
      stream_q <= stream_d;
      if (start_i) begin
        image_index_q <= '0;
        cam_word_q <= '0;
      end else begin
        if (issue_image) begin
          image_index_q <= image_index_q + OvlAw'(1);
        end
        if (issue_cam) begin
          cam_word_q <= cam_word_q + CamWordIdxW'(1);
        end
      end
    end
  end

  assign ram_en_o   = issue_image && !cancel_i;
  assign ram_addr_o = image_index_q;

  // Read data, then a register in front of the CRC to keep the RAM output
  // path short
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_image_q <= 1'b0;
      read_cam_q <= 1'b0;
      read_last_q <= 1'b0;
      read_cam_data_q <= '0;
      feed_valid_q <= 1'b0;
      feed_last_q <= 1'b0;
      feed_data_q <= '0;
      crc_done_q <= 1'b0;
    end else begin
      read_image_q <= issue_image && !cancel_i;
      read_cam_q   <= issue_cam && !cancel_i;
      read_last_q  <= issue_last && !cancel_i;
      if (issue_cam) begin
        read_cam_data_q <= cam_data;
      end

      feed_valid_q <= (read_image_q || read_cam_q) && !cancel_i;
      feed_last_q  <= read_last_q && !cancel_i;
      if (read_image_q || read_cam_q) begin
        feed_data_q <= read_image_q ? ram_rdata_i : read_cam_data_q;
      end

      crc_done_q <= feed_last_q && !cancel_i;
    end
  end

  cpt_patch_crc u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (start_i),
      .valid_i(feed_valid_q),
      .data_i (feed_data_q),
      .crc_o  (crc_o)
  );

  // Entry walk: one entry per cycle is registered, then compared against all
  // later entries, so each cycle holds one 11-bit compare per entry
  always_comb begin
    probe_dup = 1'b0;
    for (int unsigned j = 0; j < CamEntries; j++) begin
      if ((CamIdxW'(j) > probe_index_q) && entries_i[j].valid &&
          (entries_i[j].rom_addr == probe_addr_q)) begin
        probe_dup = 1'b1;
      end
    end
    probe_dup = probe_dup && probe_entry_q;
    probe_offset_bad = probe_entry_q && (ImageLenW'(probe_offset_q) >= image_len_q);
    probe_protected = probe_entry_q && ((probe_addr_q - ProtLo) <= ProtSpan);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
      walk_index_q <= '0;
      probe_valid_q <= 1'b0;
      probe_index_q <= '0;
      probe_entry_q <= 1'b0;
      probe_addr_q <= '0;
      probe_offset_q <= '0;
      walk_done_q <= 1'b0;
      offset_bad_q <= 1'b0;
      dup_q <= 1'b0;
      protected_q <= 1'b0;
    end else if (start_i || cancel_i) begin
      walk_q <= start_i && !cancel_i;
      walk_index_q <= '0;
      probe_valid_q <= 1'b0;
      walk_done_q <= 1'b0;
      offset_bad_q <= 1'b0;
      dup_q <= 1'b0;
      protected_q <= 1'b0;
    end else begin
      probe_valid_q <= walk_q;
      if (walk_q) begin
        probe_entry_q  <= entries_i[walk_index_q].valid;
        probe_addr_q   <= entries_i[walk_index_q].rom_addr;
        probe_offset_q <= entries_i[walk_index_q].ovl_offset;
        probe_index_q  <= walk_index_q;
        walk_index_q   <= walk_index_q + CamIdxW'(1);
        if (walk_index_q == LastEntry) begin
          walk_q <= 1'b0;
        end
      end

      if (probe_valid_q) begin
        offset_bad_q <= offset_bad_q || probe_offset_bad;
        dup_q <= dup_q || probe_dup;
        protected_q <= protected_q || probe_protected;
        if (probe_index_q == LastEntry) begin
          walk_done_q <= 1'b1;
        end
      end
    end
  end

  // Result
  assign crc_ok = (crc_o == header_i.crc);

  always_comb begin
    cause_o = RejNone;
    if (!size_ok_q) begin
      cause_o = RejSize;
    end else if (!rom_id_ok_q) begin
      cause_o = RejRomId;
    end else if (!version_ok_q) begin
      cause_o = RejVersion;
    end else if (offset_bad_q) begin
      cause_o = RejOffset;
    end else if (dup_q) begin
      cause_o = RejDupAddr;
    end else if (protected_q) begin
      cause_o = RejProtected;
    end else if (!crc_ok) begin
      cause_o = RejCrc;
    end
  end

  assign done_o = crc_done_q;
  assign pass_o = (cause_o == RejNone);
  assign busy_o = (stream_q != StreamIdle);

  // The CRC stream is at least 34 cycles long and the walk 17, so every entry
  // check is in before the CRC result.
  `CPT_ASSERT(WalkBeforeDone, done_o |-> walk_done_q)
  `CPT_ASSERT(StartWhenIdle, start_i |-> !busy_o)
  `CPT_ASSERT(ReadInsideImage, ram_en_o |-> (ImageLenW'(ram_addr_o) < image_len_q))
  `CPT_ASSERT(ReadOnlyWhenFree, ram_en_o |-> port_free_i)
  `CPT_ASSERT(DoneWhileBusy, done_o |-> (stream_q == StreamDrain))
  `CPT_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
