// DDR4 command decode, timing set and small helpers shared by the testbench models

package cpt_dv_pkg;
  import cpt_pkg::*;

  typedef enum int {
    CmdDes,
    CmdNop,
    CmdAct,
    CmdRd,
    CmdWr,
    CmdPre,
    CmdPreAll,
    CmdRef,
    CmdMrs,
    CmdZq,
    CmdRfu
  } ddr_cmd_e;

  typedef struct {
    ddr_cmd_e    cmd;
    int unsigned bank;
    int unsigned bg;
    int unsigned row;
    int unsigned col;
    int unsigned mr;
    int unsigned value;
    bit          ap;
  } ddr_op_t;

  // Timing limits in DFI cycles, as programmed in the timing registers
  typedef struct {
    int unsigned t_rcd;
    int unsigned t_rp;
    int unsigned t_ras;
    int unsigned t_rfc;
    int unsigned t_refi;
    int unsigned t_ccd_s;
    int unsigned t_ccd_l;
    int unsigned t_wtr_s;
    int unsigned t_wtr_l;
    int unsigned t_rtw;
    int unsigned t_rtp;
    int unsigned t_wr;
    int unsigned t_mod;
    int unsigned t_mrd;
    int unsigned t_wlmrd;
    int unsigned t_wlo;
  } ddr_timing_t;

  function automatic ddr_timing_t default_timing();
    ddr_timing_t t;
    t.t_rcd = 6;
    t.t_rp = 6;
    t.t_ras = 13;
    t.t_rfc = 140;
    t.t_refi = 3120;
    t.t_ccd_s = 1;
    t.t_ccd_l = 2;
    t.t_wtr_s = 1;
    t.t_wtr_l = 3;
    t.t_rtw = 4;
    t.t_rtp = 3;
    t.t_wr = 6;
    t.t_mod = 6;
    t.t_mrd = 2;
    t.t_wlmrd = 10;
    t.t_wlo = 3;
    return t;
  endfunction

  // Truth table of one DFI phase
  function automatic ddr_op_t decode(dfi_cmd_t phase);
    ddr_op_t op;
    logic [2:0] rcw;
    op.bank = {phase.bg, phase.ba};
    op.bg = phase.bg;
    op.row = phase.address[16:0];
    op.col = phase.address[9:0];
    op.mr = {phase.bg[0], phase.ba};
    op.value = phase.address[13:0];
    op.ap = phase.address[AddrAp];
    rcw = phase.address[AddrRasN:AddrWeN];
    if (phase.cs_n !== 1'b0) begin
      op.cmd = CmdDes;
    end else if (phase.act_n === 1'b0) begin
      op.cmd = CmdAct;
    end else begin
      case (rcw)
        3'b000: op.cmd = CmdMrs;
        3'b001: op.cmd = CmdRef;
        3'b010: op.cmd = phase.address[AddrAp] ? CmdPreAll : CmdPre;
        3'b011: op.cmd = CmdRfu;
        3'b100: op.cmd = CmdWr;
        3'b101: op.cmd = CmdRd;
        3'b110: op.cmd = CmdZq;
        default: op.cmd = CmdNop;
      endcase
    end
    return op;
  endfunction

  function automatic dfi_cmd_t encode(ddr_cmd_e cmd, int unsigned bank, int unsigned arg);
    dfi_cmd_t phase;
    phase = DfiDeselect;
    if (cmd == CmdDes) return phase;
    phase.cs_n = 1'b0;
    phase.bg = bank[3:2];
    phase.ba = bank[1:0];
    phase.address = '0;
    case (cmd)
      CmdAct: begin
        phase.act_n = 1'b0;
        phase.address = 18'(arg);
      end
      CmdMrs: phase.address[16:14] = 3'b000;
      CmdRef: phase.address[16:14] = 3'b001;
      CmdPre: phase.address[16:14] = 3'b010;
      CmdPreAll: begin
        phase.address[16:14] = 3'b010;
        phase.address[AddrAp] = 1'b1;
      end
      CmdWr: begin
        phase.address[16:14] = 3'b100;
        phase.address[9:0] = 10'(arg);
      end
      CmdRd: begin
        phase.address[16:14] = 3'b101;
        phase.address[9:0] = 10'(arg);
      end
      default: phase.address[16:14] = 3'b111;
    endcase
    if (cmd == CmdMrs) phase.address[13:0] = 14'(arg);
    return phase;
  endfunction

  function automatic string cmd_name(ddr_cmd_e cmd);
    case (cmd)
      CmdDes: return "DES";
      CmdNop: return "NOP";
      CmdAct: return "ACT";
      CmdRd: return "RD";
      CmdWr: return "WR";
      CmdPre: return "PRE";
      CmdPreAll: return "PREA";
      CmdRef: return "REF";
      CmdMrs: return "MRS";
      CmdZq: return "ZQ";
      default: return "RFU";
    endcase
  endfunction

  // Seeded xorshift so that model noise does not depend on process order
  function automatic int unsigned xorshift(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // zlib crc32 over 32-bit words, least significant byte first
  function automatic logic [31:0] crc32_word(logic [31:0] crc, logic [31:0] word);
    logic [31:0] c;
    c = crc;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      c ^= 32'(word[8*byte_index+:8]);
      for (int k = 0; k < 8; k++) begin
        c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      end
    end
    return c;
  endfunction

endpackage
