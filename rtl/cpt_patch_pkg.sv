// Patch manager register window and CAM word layout

package cpt_patch_pkg;

  import cpt_pkg::*;

  // Register offsets inside the patch window
  localparam logic [SubAw-1:0] PatchCtrlOffset = 12'h000;
  localparam logic [SubAw-1:0] PatchStatusOffset = 12'h004;
  localparam logic [SubAw-1:0] PatchVersionOffset = 12'h008;
  localparam logic [SubAw-1:0] PatchRomIdOffset = 12'h00C;
  localparam logic [SubAw-1:0] PatchWordsOffset = 12'h010;
  localparam logic [SubAw-1:0] PatchCrcOffset = 12'h014;
  localparam logic [SubAw-1:0] PatchActiveVersionOffset = 12'h018;
  localparam logic [SubAw-1:0] PatchCrcSeenOffset = 12'h01C;
  localparam logic [SubAw-1:0] PatchCamOffset = 12'h100;
  localparam logic [SubAw-1:0] PatchImageOffset = 12'h800;

  // Two words per CAM entry, so the CAM window spans 128 bytes
  localparam int unsigned CamWindowAw = CamIdxW + 3;
  localparam int unsigned CamWords = 2 * CamEntries;
  localparam int unsigned CamWordIdxW = CamIdxW + 1;

  // PATCH_CTRL bits
  localparam int unsigned CtrlActivate = 0;
  localparam int unsigned CtrlCancel = 1;
  localparam int unsigned CtrlRedirectOff = 2;

  // PATCH_STATUS
  typedef struct packed {
    logic [19:0]   unused;
    logic          locked;
    logic          fallback;
    logic          redirect;
    logic          bank;
    patch_reject_e cause;
    patch_state_e  state;
  } patch_status_t;

  // Shadow header as firmware writes it
  typedef struct packed {
    logic [31:0] version;
    logic [31:0] rom_id;
    logic [31:0] words;
    logic [31:0] crc;
  } patch_header_t;

  // CAM_LO and CAM_HI words
  typedef struct packed {
    logic [10:0]      unused;
    logic [OvlAw-1:0] ovl_offset;
    logic [RomAw-1:0] rom_addr;
    logic             valid;
  } cam_lo_t;

  typedef struct packed {
    logic [7:0]         unused;
    logic [SigW-1:0]    src_sig;
    logic [BlkOffW-1:0] blk_offset;
  } cam_hi_t;

  // Each word carries only its own fields of the entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] cam_lo_word(cam_entry_t entry);
    cam_lo_t word;
    word = '0;
    word.valid = entry.valid;
    word.rom_addr = entry.rom_addr;
    word.ovl_offset = entry.ovl_offset;
    return word;
  endfunction

  function automatic logic [31:0] cam_hi_word(cam_entry_t entry);
    cam_hi_t word;
    word = '0;
    word.blk_offset = entry.blk_offset;
    word.src_sig = entry.src_sig;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
