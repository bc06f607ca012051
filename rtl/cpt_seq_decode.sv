// Sequencer decode: classify the word, read its registers and build the
// execute controls and operands. Purely combinational; the execute stage
// registers the result when the word moves on. A word with bad parity or
// an undefined opcode decodes as a no-op, so it reaches the checker but never
// executes.

module cpt_seq_decode
  import cpt_pkg::*;
  import cpt_seq_pkg::*;
(
    input  logic [WordW-1:0] word_i,
    input  logic [  PcW-1:0] pc_i,
    output logic [RegAw-1:0] ra_idx_o,
    output logic [RegAw-1:0] rb_idx_o,
    input  logic [     31:0] ra_data_i,
    input  logic [     31:0] rb_data_i,
    output dec_t             dec_o
);

  // Expand a PHY setting index into the vector write mask
  function automatic phy_mask_t phy_index_mask(phy_index_t index);
    phy_mask_t                mask;
    logic                     unused_bit;
    logic      [ MaxBits-1:0] bits;
    logic      [MaxLanes-1:0] lanes;

    for (int unsigned b = 0; b < MaxBits; b++) begin
      bits[b] = (index.sel == SelAll) ||
                ((index.sel == SelOne) && (index.index == 6'(b))) ||
                ((index.sel == SelLane) && (index.index == 6'(b / LaneBits)));
    end
    for (int unsigned l = 0; l < MaxLanes; l++) begin
      lanes[l] = (index.sel == SelAll) ||
                 ((index.sel inside {SelOne, SelLane}) && (index.index == 6'(l)));
    end

    unused_bit = index.unused;
    mask = '0;
    unique case (index.cls)
      PhyRdDq:   mask.rd_dq = bits;
      PhyWrDq:   mask.wr_dq = bits;
      PhyWrDqs:  mask.wr_dqs = lanes;
      PhyRdGate: mask.rd_gate = lanes;
      PhyRdVref: mask.rd_vref = lanes;
      default:   mask = '0;
    endcase
    return mask;
  endfunction

  // Format views. Each view overlays the whole word and uses only its own
  // fields, so the rest of every view is unused by design.
  /* verilator lint_off UNUSEDSIGNAL */
  insn_t       insn;
  insn_alu_t   alu;
  insn_alui_t  alui;
  insn_li_t    li;
  insn_mov_t   mov;
  insn_ram_t   ram;
  insn_stat_t  stat;
  insn_mrs_t   mrs;
  insn_dcmd_t  dcmd;
  insn_grp_t   grp;
  insn_loop_t  loop;
  insn_sweep_t sweep;
  insn_br_t    br;
  insn_waitt_t waitt;
  insn_waite_t waite;
  insn_wreq_t  wreq;
  uaddr_t      uaddr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign insn = insn_t'(word_i);
  assign alu = insn_alu_t'(word_i);
  assign alui = insn_alui_t'(word_i);
  assign li = insn_li_t'(word_i);
  assign mov = insn_mov_t'(word_i);
  assign ram = insn_ram_t'(word_i);
  assign stat = insn_stat_t'(word_i);
  assign mrs = insn_mrs_t'(word_i);
  assign dcmd = insn_dcmd_t'(word_i);
  assign grp = insn_grp_t'(word_i);
  assign loop = insn_loop_t'(word_i);
  assign sweep = insn_sweep_t'(word_i);
  assign br = insn_br_t'(word_i);
  assign waitt = insn_waitt_t'(word_i);
  assign waite = insn_waite_t'(word_i);
  assign wreq = insn_wreq_t'(word_i);
  assign uaddr = mov.uaddr;

  logic word_ok;
  assign word_ok = parity_ok(word_i) && is_legal(insn.opcode);

  // Register read ports
  always_comb begin
    unique case (insn.opcode)
      OpMovW, OpLi: ra_idx_o = mov.r;
      OpDcmd:       ra_idx_o = dcmd.rs;
      OpWaitTimer:  ra_idx_o = waitt.rs;
      default:      ra_idx_o = alu.rs;
    endcase
    rb_idx_o = alu.rt;
  end

  // Operand a is the first register operand masked to the bits the
  // instruction uses, merged with its immediate. Both masks come from the word
  // alone, so only one AND-OR sits behind the register bypass.
  logic [31:0] ra_keep;
  logic [31:0] a_imm;

  always_comb begin
    ra_keep = '0;
    a_imm   = '0;
    unique case (insn.opcode)
      OpAlu, OpAluI, OpMovW, OpRamRd, OpRamWr: ra_keep = '1;
      OpLi: begin
        ra_keep = li.high ? 32'h0000_FFFF : '0;
        a_imm   = li.high ? {li.imm, 16'h0000} : 32'(li.imm);
      end
      OpStat: begin
        ra_keep = stat.use_reg ? '1 : '0;
        a_imm   = stat.use_reg ? '0 : 32'(stat.imm);
      end
      OpMrs: begin
        ra_keep = mrs.use_reg ? 32'(14'h3FFF) : '0;
        a_imm   = mrs.use_reg ? '0 : 32'(mrs.value);
      end
      OpDcmd: ra_keep = (dcmd.kind == DcmdAct) ? 32'(18'h3_FFFF) : '0;
      OpGroup: begin
        ra_keep = grp.use_reg ? 32'(8'hFF) : '0;
        a_imm   = grp.use_reg ? '0 : 32'(grp.count);
      end
      OpLoop: begin
        ra_keep = loop.use_reg ? 32'({LoopW{1'b1}}) : '0;
        a_imm   = loop.use_reg ? '0 : 32'(loop.imm);
      end
      OpWaitTimer: begin
        ra_keep = waitt.use_reg ? 32'({TimerW{1'b1}}) : '0;
        a_imm   = waitt.use_reg ? '0 : 32'(TimerW'(waitt.imm));
      end
      OpWaitEvent: begin
        ra_keep = '0;
        a_imm   = 32'(waite.mask);
      end
      OpWinReq: begin
        ra_keep = wreq.use_reg ? 32'(16'hFFFF) : '0;
        a_imm   = wreq.use_reg ? '0 : 32'(wreq.bound);
      end
      default: ;
    endcase
  end

  // Execute controls
  always_comb begin
    dec_o = '0;
    dec_o.op = ExNop;
    dec_o.pc = pc_i;
    dec_o.next_pc = pc_i + PcW'(1);
    dec_o.rd = alu.rd;
    dec_o.func = alu_func_e'(alu.func);
    dec_o.a = (ra_data_i & ra_keep) | a_imm;
    dec_o.b = rb_data_i;
    dec_o.shift = rb_data_i[4:0];
    dec_o.offset = ram.offset;
    dec_o.target = br.target;
    dec_o.cond = cond_e'(br.cond);
    dec_o.lc = br.lc;
    dec_o.seq_index = uaddr.index;
    dec_o.edge_mode = sweep.mode;

    if (word_ok) begin
      unique case (insn.opcode)
        OpSigA: dec_o.op = ExSigA;

        OpAlu: dec_o.op = ExAlu;

        OpAluI: begin
          dec_o.op = ExAlu;
          dec_o.func = alu_func_e'(alui.func);
          dec_o.b = 32'(alui.imm);
          dec_o.shift = alui.imm[4:0];
        end

        OpLi: dec_o.op = ExLi;

        OpMovR: begin
          dec_o.rd = mov.r;
          if (uaddr.space == SpaceSeq) begin
            dec_o.op = ExMovrSeq;
          end else begin
            dec_o.op = ExMovrUnit;
            dec_o.uaddr = uaddr;
          end
        end

        OpMovW: begin
          if (uaddr.space == SpaceSeq) begin
            dec_o.op = ExMovwSeq;
          end else if (uaddr.space == SpacePhy) begin
            dec_o.op = ExMovwPhy;
            dec_o.phy_mask = phy_index_mask(phy_index_t'(uaddr.index));
          end else begin
            dec_o.op = ExMovwUnit;
            dec_o.uaddr = uaddr;
            dec_o.ureg_write = 1'b1;
          end
        end

        OpRamRd: dec_o.op = ExRamRd;

        OpRamWr: begin
          dec_o.op = ExBufWr;
          dec_o.wb_kind = WbRam;
        end

        // Reserved status kinds write the status register
        OpStat: begin
          dec_o.op = ExBufWr;
          dec_o.job_end = stat.job_end;
          dec_o.wb_kind = (stat.kind == StatIrq) ? WbIrq : WbStatus;
        end

        OpMrs: begin
          dec_o.op = ExDce;
          dec_o.dce_op = DceMrs;
          dec_o.dce_mr = mrs.mr;
        end

        // Reserved DCMD kinds do nothing
        OpDcmd: begin
          dec_o.dce_bank = dcmd.bank;
          unique case (dcmd.kind)
            DcmdAct:     dec_o.dce_op = DceAct;
            DcmdPre:     dec_o.dce_op = DcePre;
            DcmdPreAll:  dec_o.dce_op = DcePreAll;
            DcmdRef:     dec_o.dce_op = DceRef;
            DcmdHoldSet: dec_o.dce_op = DceHoldSet;
            DcmdHoldClr: dec_o.dce_op = DceHoldClr;
            default:     dec_o.dce_op = DceMrs;
          endcase
          if (dcmd.kind inside {DcmdAct, DcmdPre, DcmdPreAll, DcmdRef, DcmdHoldSet,
                                DcmdHoldClr}) begin
            dec_o.op = ExDce;
          end
        end

        OpGroup: begin
          dec_o.op = ExDce;
          dec_o.dce_bank = grp.bank;
          unique case (grp.kind)
            GrpRead:  dec_o.dce_op = DceGrpRd;
            GrpWrite: dec_o.dce_op = DceGrpWr;
            GrpMpr:   dec_o.dce_op = DceGrpMpr;
            default:  dec_o.dce_op = DceGrpLvl;
          endcase
        end

        OpLoop: begin
          dec_o.op = ExLoop;
          dec_o.lc = loop.lc;
        end

        OpSetCommit: begin
          dec_o.op = ExPulse;
          dec_o.commit_arm = 1'b1;
        end

        OpWinRel: begin
          dec_o.op = ExDce;
          dec_o.dce_op = DceRelease;
        end

        OpSweep: begin
          dec_o.op = ExPulse;
          dec_o.edge_start = 1'b1;
        end

        OpTrack: begin
          dec_o.op = ExPulse;
          dec_o.track_start = 1'b1;
        end

        OpHalt:      dec_o.op = ExHalt;
        OpJmp:       dec_o.op = ExJmp;
        OpBr:        dec_o.op = ExBr;
        OpBrLoop:    dec_o.op = ExBlc;
        OpCall:      dec_o.op = ExCall;
        OpRet:       dec_o.op = ExRet;
        OpWaitTimer: dec_o.op = ExWaitT;
        OpWaitEvent: begin
          dec_o.op = ExWaitE;
          dec_o.idle_wait = waite.idle;
        end

        OpWinReq: begin
          dec_o.op = ExWinReq;
          dec_o.win_kind = wreq.kind;
        end

        default: dec_o.op = ExNop;
      endcase
    end
  end

endmodule
