// Sequencer decode: classify the word, read its registers, build the execute
// controls and the unit request payloads. Purely combinational; the execute
// stage registers the result when the word moves on. A word with bad parity or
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

  // Execute controls
  always_comb begin
    dec_o = '0;
    dec_o.op = ExNop;
    dec_o.pc = pc_i;
    dec_o.next_pc = pc_i + PcW'(1);
    dec_o.rd = alu.rd;
    dec_o.func = alu_func_e'(alu.func);
    dec_o.a = ra_data_i;
    dec_o.b = rb_data_i;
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
        end

        OpLi: begin
          dec_o.op = ExLi;
          dec_o.a  = li.high ? {li.imm, ra_data_i[15:0]} : 32'(li.imm);
        end

        OpMovR: begin
          dec_o.rd = mov.r;
          if (uaddr.space == SpaceSeq) begin
            dec_o.op = ExMovrSeq;
          end else begin
            dec_o.op   = ExMovrUnit;
            dec_o.ureg = '{valid: 1'b1, write: 1'b0, addr: uaddr, wdata: '0};
          end
        end

        OpMovW: begin
          if (uaddr.space == SpaceSeq) begin
            dec_o.op = ExMovwSeq;
          end else if (uaddr.space == SpacePhy) begin
            dec_o.op = ExMovwPhy;
            dec_o.phy_valid = 1'b1;
            dec_o.phy_mask = phy_index_mask(phy_index_t'(uaddr.index));
            dec_o.phy_code = ra_data_i[DelayW-1:0];
          end else begin
            dec_o.op   = ExMovwUnit;
            dec_o.ureg = '{valid: 1'b1, write: 1'b1, addr: uaddr, wdata: ra_data_i};
          end
        end

        OpRamRd: begin
          dec_o.op = ExRamRd;
          dec_o.wb_rd = '{valid: 1'b1, addr: ra_data_i[ResAw-1:0] + ram.offset};
        end

        OpRamWr: begin
          dec_o.op = ExBufWr;
          dec_o.wb_wr = '{
              valid: 1'b1,
              kind: WbRam,
              addr: ra_data_i[ResAw-1:0] + ram.offset,
              data: rb_data_i
          };
        end

        // Reserved status kinds write the status register
        OpStat: begin
          dec_o.op = ExBufWr;
          dec_o.job_end = stat.job_end;
          dec_o.wb_wr = '{
              valid: 1'b1,
              kind: (stat.kind == StatIrq) ? WbIrq : WbStatus,
              addr: '0,
              data: stat.use_reg ? ra_data_i : 32'(stat.imm)
          };
        end

        OpMrs: begin
          dec_o.op = ExDce;
          dec_o.dce = '{
              valid: 1'b1,
              op: DceMrs,
              mr: mrs.mr,
              bank: '0,
              arg: 18'(mrs.use_reg ? ra_data_i[13:0] : mrs.value)
          };
        end

        // Reserved DCMD kinds do nothing
        OpDcmd: begin
          dec_o.dce.bank = dcmd.bank;
          unique case (dcmd.kind)
            DcmdAct: begin
              dec_o.dce.op  = DceAct;
              dec_o.dce.arg = ra_data_i[17:0];
            end
            DcmdPre:     dec_o.dce.op = DcePre;
            DcmdPreAll:  dec_o.dce.op = DcePreAll;
            DcmdRef:     dec_o.dce.op = DceRef;
            DcmdHoldSet: dec_o.dce.op = DceHoldSet;
            DcmdHoldClr: dec_o.dce.op = DceHoldClr;
            default:     dec_o.dce.op = DceMrs;
          endcase
          if (dcmd.kind inside {DcmdAct, DcmdPre, DcmdPreAll, DcmdRef, DcmdHoldSet,
                                DcmdHoldClr}) begin
            dec_o.op = ExDce;
            dec_o.dce.valid = 1'b1;
          end
        end

        OpGroup: begin
          dec_o.op = ExDce;
          dec_o.dce.valid = 1'b1;
          dec_o.dce.bank = grp.bank;
          dec_o.dce.arg = 18'(grp.use_reg ? ra_data_i[7:0] : grp.count);
          unique case (grp.kind)
            GrpRead:  dec_o.dce.op = DceGrpRd;
            GrpWrite: dec_o.dce.op = DceGrpWr;
            GrpMpr:   dec_o.dce.op = DceGrpMpr;
            default:  dec_o.dce.op = DceGrpLvl;
          endcase
        end

        OpLoop: begin
          dec_o.op = ExLoop;
          dec_o.lc = loop.lc;
          dec_o.a  = 32'(loop.use_reg ? ra_data_i[LoopW-1:0] : loop.imm);
        end

        OpSetCommit: begin
          dec_o.op = ExPulse;
          dec_o.commit_arm = 1'b1;
        end

        OpWinRel: begin
          dec_o.op  = ExDce;
          dec_o.dce = '{valid: 1'b1, op: DceRelease, mr: '0, bank: '0, arg: '0};
        end

        OpSweep: begin
          dec_o.op = ExPulse;
          dec_o.edge_start = 1'b1;
        end

        OpTrack: begin
          dec_o.op = ExPulse;
          dec_o.track_start = 1'b1;
        end

        OpHalt:   dec_o.op = ExHalt;
        OpJmp:    dec_o.op = ExJmp;
        OpBr:     dec_o.op = ExBr;
        OpBrLoop: dec_o.op = ExBlc;
        OpCall:   dec_o.op = ExCall;
        OpRet:    dec_o.op = ExRet;

        OpWaitTimer: begin
          dec_o.op = ExWaitT;
          dec_o.a  = 32'(waitt.use_reg ? ra_data_i[TimerW-1:0] : TimerW'(waitt.imm));
        end

        OpWaitEvent: begin
          dec_o.op = ExWaitE;
          dec_o.a  = 32'(waite.mask);
        end

        OpWinReq: begin
          dec_o.op = ExWinReq;
          dec_o.win = '{
              valid: 1'b1,
              kind: wreq.kind,
              bound: wreq.use_reg ? ra_data_i[15:0] : wreq.bound
          };
        end

        default: dec_o.op = ExNop;
      endcase
    end
  end


endmodule
