// Unit testbench of the control-flow checker.
// Small programs are laid out and signed here with our own per-class solver.
// A walker plays them the way the sequencer would, and a reference model of
// the checker's rules predicts every checkpoint and the first error with its
// cycle. Each test then compares the DUT cycle by cycle.

// Instruction views are cast whole and read field by field, so most of
// their bits are unused here.
// verilator lint_off UNUSEDSIGNAL

module tb_cpt_cfc;
  import cpt_pkg::*;

  parameter bit PatchEnable = 1'b1;

  // Protected range of the checker here, apart from the ROM's own
  localparam logic [RomAw-1:0] ProtLo = 11'h010;
  localparam logic [RomAw-1:0] ProtHi = 11'h05F;

  localparam int WatchdogCycles = 400000;
  localparam int DefaultWaitLimit = 1000;
  localparam int WaitCycles = 6;
  localparam int TailCycles = 24;
  localparam int NoError = -1;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic      clk;
  logic      rst_n = 1'b1;
  cfc_cfg_t  cfg;
  cfc_word_t word;
  cfc_exec_t exec_ev;
  logic      cap_err;
  logic      dfi_err;
  logic      ref_err;
  logic      win_err;
  logic      abort;
  err_t      err;
  logic      chkpt;
  logic      in_patched;
  cfc_stat_t stat;
  ureg_req_t ureg_req;
  ureg_rsp_t ureg_rsp;

  cpt_cfc #(
    .PatchEnable(PatchEnable),
    .ProtLo     (ProtLo),
    .ProtHi     (ProtHi)
  ) dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .cfg_i       (cfg),
    .word_i      (word),
    .exec_i      (exec_ev),
    .cap_err_i   (cap_err),
    .dfi_err_i   (dfi_err),
    .ref_err_i   (ref_err),
    .win_err_i   (win_err),
    .abort_i     (abort),
    .err_o       (err),
    .chkpt_o     (chkpt),
    .in_patched_o(in_patched),
    .stat_o      (stat),
    .ureg_req_i  (ureg_req),
    .ureg_rsp_o  (ureg_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Cycle watchdog
  int unsigned cycle_count;
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count >= WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle_count);
    end
  end

  int failures;

  function automatic string cls_name(int k);
    err_class_e cls;
    cls = err_class_e'(k);
    return cls.name();
  endfunction

  function automatic void fail(string msg);
    failures++;
    $error("%s", msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Program and per-class signature solver
  // ---------------------------------------------------------------------------

  typedef enum int {
    EndJmp,
    EndBr,
    EndLoop,
    EndCall,
    EndRet,
    EndWaitT,
    EndWaitE,
    EndWreq,
    EndHalt
  } end_e;

  typedef struct {
    int          base;
    int          body;
    end_e        kind;
    int          target;
    bit          zero_entry;
    int          writes;
    int          job_end;
    bit          idle;
    logic [15:0] s;
    logic [15:0] a;
    logic [15:0] d;
  } blk_t;

  typedef struct {
    int src;
    int offset;
    int dst;
  } redir_t;

  typedef struct {
    int          ovl_pc;
    int          offset;
    logic [15:0] sig;
  } cam_t;

  blk_t blk[$];
  redir_t redir[$];
  cam_t cam[int];
  logic [31:0] mem[int];
  int org_pc;
  int uf[$];

  opcode_e body_ops[$] = '{
      OpAlu,
      OpAluI,
      OpLi,
      OpMovR,
      OpMovW,
      OpRamRd,
      OpMrs,
      OpDcmd,
      OpGroup,
      OpLoop,
      OpSetCommit,
      OpWinRel,
      OpSweep,
      OpTrack
  };

  function automatic logic [31:0] with_parity(logic [31:0] w);
    w[31] = 1'b0;
    w[31] = ^w;
    return w;
  endfunction

  function automatic logic [31:0] make_word(opcode_e op, logic [25:0] operand);
    return with_parity({1'b0, op, operand});
  endfunction

  function automatic logic [31:0] make_hdr(opcode_e op, logic [9:0] len, logic [15:0] value);
    return with_parity({1'b0, op, len, value});
  endfunction

  // The reference rule of the check
  function automatic bit ref_sig_ok(logic [15:0] sreg, logic [15:0] areg, logic [15:0] distance,
                                    logic [15:0] sig);
    return (sreg ^ areg ^ distance) == sig;
  endfunction

  function automatic void prog_clear();
    blk.delete();
    redir.delete();
    cam.delete();
    mem.delete();
    org_pc = 0;
  endfunction

  function automatic void org(int pc);
    org_pc = pc;
  endfunction

  function automatic int add_blk(int body, end_e kind, int target = -1, bit zero_entry = 0,
                                 int writes = 0, int job_end = -1);
    blk_t b;
    b.base = org_pc;
    b.body = body;
    b.kind = kind;
    b.target = target;
    b.zero_entry = zero_entry;
    b.writes = writes;
    b.job_end = job_end;
    b.idle = 1'b0;
    b.s = '0;
    b.a = '0;
    b.d = '0;
    blk.push_back(b);
    org_pc += 3 + body + 1;
    return blk.size() - 1;
  endfunction

  function automatic void add_redirect(int src, int offset, int dst);
    redir_t r;
    r.src = src;
    r.offset = offset;
    r.dst = dst;
    redir.push_back(r);
  endfunction

  function automatic int uf_find(int x);
    while (uf[x] != x) begin
      x = uf[x];
    end
    return x;
  endfunction

  function automatic void uf_join(int x, int y);
    x = uf_find(x);
    y = uf_find(y);
    if (x != y) begin
      uf[x] = y;
    end
  endfunction

  function automatic int exit_node(int i);
    return 2 * i;
  endfunction

  function automatic int entry_node(int i);
    return 2 * i + 1;
  endfunction

  // Join the exit side of i with the entry side of j for every edge, one
  // constant per class, zero for classes that hold a vector or call entry.
  function automatic void sign_blocks();
    int n;
    int zero;
    logic [15:0] cls_c[int];
    logic [15:0] used[$];
    n = blk.size();
    zero = 2 * n;
    uf.delete();
    for (int k = 0; k <= zero; k++) begin
      uf.push_back(k);
    end

    for (int i = 0; i < n; i++) begin
      logic [15:0] s;
      do begin
        s = 16'($urandom());
      end while (s inside {used});
      used.push_back(s);
      blk[i].s = s;

      unique case (blk[i].kind)
        EndJmp: uf_join(exit_node(i), entry_node(blk[i].target));
        EndBr, EndLoop: begin
          uf_join(exit_node(i), entry_node(blk[i].target));
          uf_join(exit_node(i), entry_node(i + 1));
        end
        EndCall: begin
          uf_join(exit_node(i), entry_node(i + 1));
          uf_join(entry_node(blk[i].target), zero);
        end
        EndWaitT, EndWaitE, EndWreq: uf_join(exit_node(i), entry_node(i + 1));
        default: ;
      endcase
      if (blk[i].zero_entry) begin
        uf_join(entry_node(i), zero);
      end
    end
    foreach (redir[r]) begin
      uf_join(exit_node(redir[r].src), entry_node(redir[r].dst));
    end

    used.delete();
    cls_c[uf_find(zero)] = '0;
    used.push_back('0);
    for (int k = 0; k < zero; k++) begin
      int root;
      root = uf_find(k);
      if (!cls_c.exists(root)) begin
        logic [15:0] c;
        do begin
          c = 16'($urandom());
        end while (c inside {used});
        used.push_back(c);
        cls_c[root] = c;
      end
    end
    for (int i = 0; i < n; i++) begin
      blk[i].a = blk[i].s ^ cls_c[uf_find(exit_node(i))];
      blk[i].d = blk[i].s ^ cls_c[uf_find(entry_node(i))];
    end

    // Every legal edge must check
    for (int i = 0; i < n; i++) begin
      int t;
      t = blk[i].target;
      unique case (blk[i].kind)
        EndJmp: edge_check(i, t);
        EndBr, EndLoop: begin
          edge_check(i, t);
          edge_check(i, i + 1);
        end
        EndCall: begin
          edge_check(i, i + 1);
          if (!ref_sig_ok('0, '0, blk[t].d, blk[t].s)) begin
            $fatal(1, "solver: call entry %0d does not check", t);
          end
        end
        EndWaitT, EndWaitE, EndWreq: edge_check(i, i + 1);
        default: ;
      endcase
    end
    foreach (redir[r]) begin
      edge_check(redir[r].src, redir[r].dst);
    end
  endfunction

  function automatic void edge_check(int i, int j);
    if (!ref_sig_ok(blk[i].s, blk[i].a, blk[j].d, blk[j].s)) begin
      $fatal(1, "solver: edge %0d -> %0d does not check", i, j);
    end
  endfunction

  function automatic opcode_e end_opcode(end_e kind);
    unique case (kind)
      EndJmp:   return OpJmp;
      EndBr:    return OpBr;
      EndLoop:  return OpBrLoop;
      EndCall:  return OpCall;
      EndRet:   return OpRet;
      EndWaitT: return OpWaitTimer;
      EndWaitE: return OpWaitEvent;
      EndWreq:  return OpWinReq;
      default:  return OpHalt;
    endcase
  endfunction

  function automatic void emit();
    foreach (blk[i]) begin
      int pc;
      insn_br_t br;
      insn_waite_t wt;
      insn_stat_t st;
      pc = blk[i].base;
      mem[pc] = make_hdr(OpSigD, '0, blk[i].d);
      mem[pc+1] = make_hdr(OpSigS, 10'(blk[i].body + 1), blk[i].s);
      mem[pc+2] = make_hdr(OpSigA, '0, blk[i].a);
      for (int k = 0; k < blk[i].body; k++) begin
        if (k < blk[i].writes) begin
          mem[pc+3+k] = make_word(OpRamWr, 26'($urandom()));
        end else if (k == blk[i].job_end) begin
          st = insn_stat_t'(make_word(OpStat, 26'($urandom())));
          st.kind = StatStatus;
          st.job_end = 1'b1;
          mem[pc+3+k] = with_parity(32'(st));
        end else begin
          mem[pc+3+k] = make_word(body_ops[$urandom_range(body_ops.size()-1)], 26'($urandom()));
        end
      end
      br = insn_br_t'(make_word(end_opcode(blk[i].kind), 26'($urandom())));
      br.target = (blk[i].target >= 0) ? 12'(blk[blk[i].target].base) : '0;
      if (is_tagged(br.opcode)) begin
        br.tag = blk[i].s[TagW-1:0];
      end
      wt = insn_waite_t'(br);
      if (wt.opcode == OpWaitEvent) begin
        wt.idle = blk[i].idle;
      end
      mem[pc+3+blk[i].body] = with_parity(32'(wt));
    end
    foreach (redir[r]) begin
      cam_t c;
      c.ovl_pc = blk[redir[r].dst].base;
      c.offset = redir[r].offset;
      c.sig = blk[redir[r].src].s;
      cam[blk[redir[r].src].base+3+redir[r].offset] = c;
    end
  endfunction

  function automatic void build();
    sign_blocks();
    emit();
  endfunction

  function automatic int end_pc(int i);
    return blk[i].base + 3 + blk[i].body;
  endfunction

  function automatic int body_pc(int i, int k);
    return blk[i].base + 3 + k;
  endfunction

  // ---------------------------------------------------------------------------
  // Trace: one record per cycle, as the sequencer would drive the checker
  // ---------------------------------------------------------------------------

  typedef struct {
    cfc_word_t word;
    cfc_exec_t exec;
    logic      cap;
    logic      dfi;
    logic      refr;
    logic      win;
    logic      abort;
    bit        pc_set;
    bit        depth_clear;
    int        depth_force;
  } cyc_t;

  cyc_t                tr             [            $];
  int                  cur;

  // Expectations
  bit                  exp_chk        [int];
  int                  sig_pass_at    [            $];
  int                  exp_err_cycle;
  int                  exp_err_cls;
  int                  exp_err_pc;
  int                  exp_cnt        [NumErrClasses];
  int                  exp_consec;
  int                  exp_last_cls;
  int                  exp_last_pc;
  bit                  exp_in_patched;
  bit                  exp_logged;
  int                  exp_first_cls;
  int                  exp_first_pc;
  logic [TimeoutW-1:0] tmo;
  bit                  exp_patched    [int];

  // First error found by the reference: cycle of the source, class, PC
  int                  ref_src_cycle;
  int                  ref_cls;
  int                  ref_pc;

  // Walker knobs
  bit                  plan           [int]           [$];
  int                  stall_at       [int];
  int                  pc_alias       [int];
  int                  force_next     [int];
  int                  redirect_extra [int];
  int                  hang_pc;
  int                  wait_len;
  int                  upset          [int];
  logic [   WaitW-1:0] wlim;

  // Walker and reference state
  int                  seq_stack      [            $];
  int                  seq_depth;
  int                  r_state;
  int                  r_count;
  int                  r_len;
  logic [        15:0] r_sreg;
  logic [        15:0] r_areg;
  logic [        15:0] r_calc;
  logic [        31:0] r_stack        [            $];

  localparam int RHdrD = 0;
  localparam int RHdrS = 1;
  localparam int RHdrA = 2;
  localparam int RBody = 3;

  function automatic cyc_t idle_cyc();
    cyc_t c;
    c = '{default: '0};
    c.depth_force = -1;
    return c;
  endfunction

  function automatic void slot(int k);
    while (tr.size() <= k) begin
      tr.push_back(idle_cyc());
    end
  endfunction

  function automatic void ref_error(int cycle, err_class_e cls, int pc);
    if ((ref_src_cycle < 0) || (cycle < ref_src_cycle) ||
        ((cycle == ref_src_cycle) && (int'(cls) < ref_cls))) begin
      ref_src_cycle = cycle;
      ref_cls = int'(cls);
      ref_pc = pc;
    end
  endfunction

  function automatic void ref_clear();
    r_state = RHdrD;
    r_count = 0;
    r_len   = 0;
    r_sreg  = '0;
    r_areg  = '0;
    r_calc  = '0;
    r_stack.delete();
    seq_stack.delete();
    seq_depth = 0;
  endfunction

  function automatic void trace_begin();
    tr.delete();
    exp_chk.delete();
    sig_pass_at.delete();
    exp_patched.delete();
    exp_err_cycle = NoError;
    exp_err_cls = 0;
    exp_err_pc = 0;
    ref_src_cycle = NoError;
    ref_cls = 0;
    ref_pc = 0;
    ref_clear();
    slot(0);
    tr[0].exec.vector = 1'b1;
    cur = 2;
  endfunction

  function automatic void knobs_clear();
    plan.delete();
    stall_at.delete();
    pc_alias.delete();
    force_next.delete();
    redirect_extra.delete();
    upset.delete();
    hang_pc  = -1;
    wait_len = WaitCycles;
    wlim     = WaitW'(DefaultWaitLimit);
  endfunction

  // Reference model of the word checks
  function automatic void ref_word(int cycle, int seen_pc, logic [31:0] w, bit redirect, int offset,
                                   logic [15:0] src_sig);
    insn_hdr_t h;
    insn_t insn;
    insn_end_t e;
    insn_waite_t wt;
    opcode_e op;
    word_kind_e kind;
    bit pc_ok;
    bit prot;
    h = insn_hdr_t'(w);
    insn = insn_t'(w);
    e = insn_end_t'(w);
    wt = insn_waite_t'(w);
    op = insn.opcode;
    kind = word_kind(w);
    pc_ok = (seen_pc < 'h800) || (PatchEnable && (seen_pc <= 'h9FF));
    prot = (seen_pc >= int'(ProtLo)) && (seen_pc <= int'(ProtHi));
    if (!parity_ok(w)) begin
      ref_error(cycle, ErrParity, seen_pc);
      if (!pc_ok) begin
        ref_error(cycle, ErrIllegal, seen_pc);
      end
      return;
    end
    if (!pc_ok || (kind == KindIllegal) || ((op == OpWaitEvent) && wt.idle && !prot)) begin
      ref_error(cycle, ErrIllegal, seen_pc);
      return;
    end
    if (redirect && (kind != KindSigD)) begin
      ref_error(cycle, ErrEnterExit, seen_pc);
      return;
    end
    unique case (r_state)
      RHdrD: begin
        if (kind != KindSigD) begin
          ref_error(cycle, ErrEnterExit, seen_pc);
          return;
        end
        r_calc  = r_sreg ^ r_areg ^ h.value;
        r_state = RHdrS;
      end
      RHdrS: begin
        if (kind != KindSigS) begin
          ref_error(cycle, ErrEnterExit, seen_pc);
          return;
        end
        if (h.body_len == 0) begin
          ref_error(cycle, ErrBlockLen, seen_pc);
        end
        if (r_calc == h.value) begin
          exp_chk[cycle+1] = 1'b1;
          sig_pass_at.push_back(cycle);
        end else begin
          ref_error(cycle, ErrSignature, seen_pc);
        end
        r_sreg  = h.value;
        r_len   = int'(h.body_len);
        r_state = RHdrA;
      end
      RHdrA: begin
        if (kind != KindSigA) begin
          ref_error(cycle, ErrEnterExit, seen_pc);
          return;
        end
        r_areg  = h.value;
        r_count = 0;
        r_state = RBody;
      end
      default: begin
        if (redirect) begin
          if ((r_count != offset) || (r_sreg != src_sig)) begin
            ref_error(cycle, ErrBlockLen, seen_pc);
          end
          r_calc  = r_sreg ^ r_areg ^ h.value;
          r_state = RHdrS;
        end else if (kind == KindBody) begin
          r_count++;
          if (r_count >= r_len) begin
            ref_error(cycle, ErrBlockLen, seen_pc);
          end
        end else if (kind == KindBlkEnd) begin
          r_count++;
          if ((r_count != r_len) || (is_tagged(op) && (e.tag != r_sreg[TagW-1:0]))) begin
            ref_error(cycle, ErrBlockLen, seen_pc);
          end else if (is_waiting(op)) begin
            exp_chk[cycle+1] = 1'b1;
          end
          r_state = RHdrD;
        end else begin
          ref_error(cycle, ErrEnterExit, seen_pc);
        end
      end
    endcase
  endfunction

  // Present one word; returns its last execute cycle
  function automatic int put_word(int pc, logic [31:0] w, bit redirect, int offset,
                                  logic [15:0] src_sig);
    int seen_pc;
    int stall;
    int x;
    seen_pc = pc_alias.exists(pc) ? pc_alias[pc] : pc;
    stall = stall_at.exists(pc) ? stall_at[pc] : 0;
    x = cur + 1 + stall;
    slot(x);
    tr[cur].word.valid = 1'b1;
    tr[cur].word.pc = 12'(seen_pc);
    tr[cur].word.word = w;
    tr[cur].word.redirect = redirect;
    tr[cur].word.redirect_offset = 8'(offset);
    tr[cur].word.redirect_sig = src_sig;
    ref_word(cur, seen_pc, w, redirect, offset, src_sig);
    for (int k = cur + 1; k <= x; k++) begin
      tr[k].exec.pc = 12'(seen_pc);
      tr[k].pc_set = 1'b1;
      tr[k].exec.stall = k < x;
    end
    cur = x;
    return x;
  endfunction

  // Walk the program from pc; stops at HALT, at the first error the reference
  // finds, at a return with an empty stack, or after max_words words.
  function automatic void walk(int start_pc, int max_words = 400);
    int pc;
    pc = start_pc;
    for (int n = 0; n < max_words; n++) begin
      int fetch_pc;
      bit redirect;
      int offset;
      logic [15:0] src_sig;
      logic [31:0] w;
      insn_t insn;
      insn_stat_t st;
      insn_br_t br;
      int x;
      int next_pc;
      bit taken;

      fetch_pc = pc;
      redirect = 1'b0;
      offset   = 0;
      src_sig  = '0;
      if (cam.exists(pc)) begin
        fetch_pc = cam[pc].ovl_pc;
        redirect = 1'b1;
        offset   = cam[pc].offset + (redirect_extra.exists(pc) ? redirect_extra[pc] : 0);
        src_sig  = cam[pc].sig;
      end
      w = mem.exists(fetch_pc) ? mem[fetch_pc] : '0;
      x = put_word(fetch_pc, w, redirect, offset, src_sig);
      if ((ref_src_cycle >= 0) || (fetch_pc == hang_pc)) begin
        return;
      end

      insn = insn_t'(w);
      st   = insn_stat_t'(w);
      br   = insn_br_t'(w);
      if (insn.opcode == OpRamWr) begin
        tr[x].exec.buf_write = 1'b1;
      end
      if ((insn.opcode == OpStat) && st.job_end) begin
        tr[x].exec.job_end = 1'b1;
      end

      next_pc = fetch_pc + 1;
      taken   = 1'b0;
      if (is_block_end(insn.opcode)) begin
        tr[x].exec.blk_end = 1'b1;
        unique case (insn.opcode)
          OpJmp: begin
            taken   = 1'b1;
            next_pc = int'(br.target);
          end
          OpBr, OpBrLoop: begin
            if (plan.exists(fetch_pc) && (plan[fetch_pc].size() > 0)) begin
              taken = plan[fetch_pc].pop_front();
            end
            if (taken) begin
              next_pc = int'(br.target);
            end
          end
          OpCall: begin
            tr[x].exec.call = 1'b1;
            taken = 1'b1;
            next_pc = int'(br.target);
            if (seq_depth == CallDepth) begin
              ref_error(x, ErrStack, fetch_pc);
              return;
            end
            seq_stack.push_back(fetch_pc + 1);
            seq_depth++;
            r_stack.push_back({r_sreg, r_areg});
            r_sreg = '0;
            r_areg = '0;
          end
          OpRet: begin
            tr[x].exec.ret = 1'b1;
            taken = 1'b1;
            if (seq_depth == 0) begin
              ref_error(x, ErrStack, fetch_pc);
              return;
            end
            next_pc = seq_stack.pop_back();
            seq_depth--;
            {r_sreg, r_areg} = r_stack.pop_back();
          end
          OpWaitTimer, OpWaitEvent, OpWinReq: begin
            bit bounded;
            bounded = (insn.opcode == OpWaitEvent) && !w[25];
            slot(x + wait_len);
            tr[x].exec.wait_begin = 1'b1;
            tr[x+wait_len-1].exec.wait_end = 1'b1;
            for (int k = x; k < x + wait_len; k++) begin
              tr[k].exec.waiting = 1'b1;
              tr[k].exec.bounded_wait = bounded;
              tr[k].exec.pc = 12'(fetch_pc);
              tr[k].pc_set = 1'b1;
            end
            // Waited WAIT_LIMIT cycles in the cycle x + limit, ending or not
            if (bounded && (wlim != 0) && (wait_len > int'(wlim))) begin
              ref_error(x + int'(wlim), ErrTimeout, fetch_pc);
            end
            cur = x + wait_len;
          end
          default: begin
            return;
          end
        endcase
        if (force_next.exists(fetch_pc)) begin
          taken   = 1'b1;
          next_pc = force_next[fetch_pc];
        end
        tr[x].exec.taken = taken;
        if (taken) begin
          cur = x + 2;
        end
      end
      // A fetch upset: the next word comes from elsewhere with no bubble
      if (upset.exists(fetch_pc)) begin
        next_pc = upset[fetch_pc];
      end
      pc = next_pc;
    end
  endfunction

  // Enter a vector: pulse, then the vector's SIGD two cycles later
  function automatic void enter_vector(int pc, int max_words = 400);
    slot(cur);
    tr[cur].exec.vector = 1'b1;
    cur += 2;
    ref_clear();
    walk(pc, max_words);
  endfunction

  function automatic void idle(int n);
    slot(cur + n);
    cur += n;
  endfunction

  // Timeout reference: counted cycles since the last passing check
  function automatic void ref_timeout(int bound);
    int count;
    bit armed;
    insn_t insn;
    if (bound == 0) begin
      return;
    end
    fill_pc();
    count = 0;
    armed = 1'b1;
    foreach (tr[k]) begin
      bit check;
      check = 1'b0;
      foreach (sig_pass_at[i]) begin
        if (sig_pass_at[i] == k) begin
          check = 1'b1;
        end
      end
      if (armed && (count >= bound) && !tr[k].exec.vector) begin
        ref_error(k, ErrTimeout, int'(tr[k].exec.pc));
        return;
      end
      insn = insn_t'(tr[k].word.word);
      if (tr[k].word.valid && (insn.opcode == OpHalt)) begin
        armed = 1'b0;
      end
      if (check || tr[k].exec.vector) begin
        count = 0;
        armed = 1'b1;
      end else if (!tr[k].exec.waiting && !tr[k].exec.stall) begin
        count++;
      end
    end
  endfunction

  function automatic void fill_pc();
    int pc;
    pc = 0;
    foreach (tr[k]) begin
      if (tr[k].pc_set) begin
        pc = int'(tr[k].exec.pc);
      end else begin
        tr[k].exec.pc = 12'(pc);
      end
    end
  endfunction

  // The sequencer's call depth after each cycle's call or return, cleared in
  // the error cycle and at a vector
  function automatic void fill_depth();
    int depth;
    depth = 0;
    foreach (tr[k]) begin
      if (tr[k].exec.vector || tr[k].depth_clear) begin
        depth = 0;
      end else if (tr[k].exec.call && (depth < CallDepth)) begin
        depth++;
      end else if (tr[k].exec.ret && (depth > 0)) begin
        depth--;
      end
      tr[k].exec.depth = 3'(depth);
      if (tr[k].depth_force >= 0) begin
        tr[k].exec.depth = 3'(tr[k].depth_force);
      end
    end
  endfunction

  // Cut the trace at the error pulse and enter the recovery vector after it
  function automatic void recover(int recovery_pc);
    int e;
    int keys[$];
    e = ref_src_cycle + 1;
    exp_err_cycle = e;
    exp_err_cls = ref_cls;
    exp_err_pc = ref_pc;
    exp_cnt[ref_cls]++;
    exp_last_cls = ref_cls;
    exp_last_pc  = ref_pc;
    if (!exp_logged) begin
      exp_logged = 1'b1;
      exp_first_cls = ref_cls;
      exp_first_pc = ref_pc;
    end
    if ((ref_cls != int'(ErrAbort)) && (exp_consec < 65535)) begin
      exp_consec++;
    end
    foreach (exp_chk[k]) begin
      if (k >= e) begin
        keys.push_back(k);
      end
    end
    foreach (keys[i]) begin
      exp_chk.delete(keys[i]);
    end
    while (tr.size() > e + 1) begin
      void'(tr.pop_back());
    end
    slot(e);
    tr[e].depth_clear = 1'b1;
    cur = e + 1;
    ref_src_cycle = NoError;
    enter_vector(recovery_pc);
  endfunction

  // ---------------------------------------------------------------------------
  // Play a trace and compare every cycle
  // ---------------------------------------------------------------------------

  task automatic drive(cyc_t c);
    word <= c.word;
    exec_ev <= c.exec;
    cap_err <= c.cap;
    dfi_err <= c.dfi;
    ref_err <= c.refr;
    win_err <= c.win;
    abort <= c.abort;
  endtask

  task automatic play(string name);
    int errs_seen;
    errs_seen = 0;
    fill_pc();
    fill_depth();
    for (int k = 0; k < tr.size(); k++) begin
      @(posedge clk);
      #1;
      drive(tr[k]);
      if ($test$plusargs("dump")) begin
        $display("%s %0d: word %0b %03h %08h %0b, exec %03h d%0d c%0b r%0b v%0b s%0b w%0b b%0b",
               name, k, tr[k].word.valid, tr[k].word.pc, tr[k].word.word, tr[k].word.redirect,
               tr[k].exec.pc, tr[k].exec.depth, tr[k].exec.call, tr[k].exec.ret,
               tr[k].exec.vector, tr[k].exec.stall, tr[k].exec.waiting,
               tr[k].exec.bounded_wait);
      end
      if (k == 0) begin
        cfg.timeout <= tmo;
        cfg.wait_limit <= wlim;
      end
      @(negedge clk);
      if (err.valid) begin
        errs_seen++;
        if (k != exp_err_cycle) begin
          fail($sformatf("%s: unexpected error %s at cycle %0d", name, err.cls.name(), k));
        end else if (int'(err.cls) != exp_err_cls) begin
          fail($sformatf(
               "%s: error %s at cycle %0d, expected %s",
               name,
               err.cls.name(),
               k,
               cls_name(
                   exp_err_cls
               )
               ));
        end
      end else if (k == exp_err_cycle) begin
        fail($sformatf("%s: no error at cycle %0d, expected %s", name, k, cls_name(exp_err_cls)));
      end
      if (chkpt != exp_chk.exists(k)) begin
        fail($sformatf(
             "%s: checkpoint %0b at cycle %0d, expected %0b", name, chkpt, k, exp_chk.exists(k)));
      end
      if (exp_patched.exists(k) && (in_patched != exp_patched[k])) begin
        fail($sformatf(
             "%s: in_patched %0b at cycle %0d, expected %0b", name, in_patched, k, exp_patched[k]));
      end
      if (ureg_rsp != '0) begin
        fail($sformatf("%s: unit register response without a read at cycle %0d", name, k));
      end
      if ((exp_err_cycle >= 0) && (k == exp_err_cycle + 1)) begin
        if ((int'(stat.last_cls) != exp_err_cls) || (int'(stat.last_pc) != exp_err_pc)) begin
          fail($sformatf(
               "%s: last error logged as %s at %03h, expected %s at %03h",
               name,
               stat.last_cls.name(),
               stat.last_pc,
               cls_name(
                   exp_err_cls
               ),
               exp_err_pc
               ));
        end
        if (!stat.logged || (int'(stat.first_cls) != exp_first_cls) ||
            (int'(stat.first_pc) != exp_first_pc)) begin
          fail($sformatf(
               "%s: first error logged as %s at %03h, expected %s at %03h",
               name,
               stat.first_cls.name(),
               stat.first_pc,
               cls_name(
                   exp_first_cls
               ),
               exp_first_pc
               ));
        end
      end
    end
    @(posedge clk);
    #1;
    drive(idle_cyc());
    @(negedge clk);
    check_counts(name);
    $display("[%0t] %s: %0d cycles, %0d checkpoints, %0d errors", $time, name, tr.size(),
             exp_chk.size(), errs_seen);
  endtask

  function automatic void check_counts(string name);
    for (int k = 0; k < NumErrClasses; k++) begin
      if (int'(stat.count[k]) != exp_cnt[k]) begin
        fail($sformatf(
             "%s: count of %s is %0d, expected %0d", name, cls_name(k), stat.count[k], exp_cnt[k]));
      end
    end
  endfunction

  task automatic ureg_read(logic [11:0] index, output logic [31:0] data);
    @(posedge clk);
    #1;
    ureg_req <= '{
        valid: 1'b1,
        write: 1'b0,
        addr: '{space: SpaceCfc, index: index},
        wdata: '0
    };
    @(posedge clk);
    #1;
    ureg_req <= '0;
    @(negedge clk);
    if (!ureg_rsp.valid) begin
      fail($sformatf("unit register read of %03h not answered", index));
    end
    data = ureg_rsp.rdata;
  endtask

  task automatic ureg_expect(logic [11:0] index, logic [31:0] value, string what);
    logic [31:0] data;
    ureg_read(index, data);
    if (data !== value) begin
      fail($sformatf("%s: read %0h, expected %0h", what, data, value));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Programs
  // ---------------------------------------------------------------------------

  // Main program: a guarded loop, nested calls, a wait and a HALT, followed by
  // the recovery routine. Block indices are fixed by the order below.
  int b_guard, b_loop, b_exit, b_join, b_call2, b_wait, b_halt;
  int b_sub, b_inner, b_subret, b_leaf;
  int b_rec, b_rec_end;

  function automatic void prog_main();
    prog_clear();
    org('h000);
    b_guard = add_blk(2, EndBr, 3, 1);
    b_loop = add_blk(3, EndLoop, 1, 0, 1);
    b_exit = add_blk(1, EndJmp, 3);
    b_join = add_blk(2, EndCall, 7);
    b_call2 = add_blk(1, EndCall, 7);
    b_wait = add_blk(2, EndWaitE);
    b_halt = add_blk(1, EndHalt);
    b_sub = add_blk(2, EndBr, 9);
    b_inner = add_blk(1, EndCall, 10);
    b_subret = add_blk(1, EndRet);
    b_leaf = add_blk(2, EndRet);
    b_rec = add_blk(2, EndWaitT, -1, 1);
    b_rec_end = add_blk(1, EndHalt);
    build();
  endfunction

  function automatic void plan_main(bit guard_taken, int loops, bit sub_taken);
    plan[end_pc(b_guard)] = '{guard_taken};
    for (int k = 0; k < loops; k++) begin
      plan[end_pc(b_loop)].push_back(1'b1);
    end
    plan[end_pc(b_loop)].push_back(1'b0);
    plan[end_pc(b_sub)] = '{1'b0, sub_taken};
  endfunction

  function automatic int rec_pc();
    return blk[b_rec].base;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Clean stream: checkpoints at every SIGS and at the wait, none at HALT
  task automatic t_clean(bit guard_taken, int loops, int timeout, bit stalls);
    string name;
    name = $sformatf("clean guard=%0b loops=%0d stalls=%0b", guard_taken, loops, stalls);
    prog_main();
    knobs_clear();
    plan_main(guard_taken, loops, 1'b1);
    if (stalls) begin
      stall_at[body_pc(b_loop, 1)] = 3 * timeout;
      stall_at[body_pc(b_sub, 0)] = 2;
      wait_len = 4 * timeout;
    end
    tmo = TimeoutW'(timeout);
    trace_begin();
    walk(blk[b_guard].base);
    idle(TailCycles + 2 * timeout);
    ref_timeout(timeout);
    if (ref_src_cycle >= 0) begin
      fail($sformatf("%s: reference finds %s at %0d", name, cls_name(ref_cls), ref_src_cycle));
    end
    play(name);
  endtask

  // Largest counted gap between checks passes; one less times out
  task automatic t_timeout_boundary();
    int gap;
    int count;
    prog_main();
    knobs_clear();
    plan_main(1'b0, 2, 1'b1);
    stall_at[body_pc(b_join, 0)] = 5;
    trace_begin();
    walk(blk[b_guard].base);
    gap = 0;
    for (int i = 1; i < sig_pass_at.size(); i++) begin
      count = 0;
      for (int k = sig_pass_at[i-1] + 1; k <= sig_pass_at[i]; k++) begin
        if (!tr[k].exec.waiting && !tr[k].exec.stall) begin
          count++;
        end
      end
      if (count > gap) begin
        gap = count;
      end
    end
    tmo = TimeoutW'(gap);
    idle(TailCycles);
    ref_timeout(gap);
    if (ref_src_cycle >= 0) begin
      fail("timeout boundary: reference times out at the largest gap");
    end
    play($sformatf("timeout bound %0d, largest gap", gap));

    knobs_clear();
    plan_main(1'b0, 2, 1'b1);
    stall_at[body_pc(b_join, 0)] = 5;
    tmo = TimeoutW'(gap - 1);
    trace_begin();
    walk(blk[b_guard].base);
    ref_timeout(gap - 1);
    if (ref_cls != int'(ErrTimeout)) begin
      fail("timeout boundary: reference does not time out one below the gap");
    end
    recover(rec_pc());
    idle(TailCycles);
    play($sformatf("timeout bound %0d, one below", gap - 1));
  endtask

  // The sequencer stops delivering words after a SIGS
  task automatic t_timeout_hang(int timeout);
    int check;
    prog_main();
    knobs_clear();
    plan_main(1'b0, 1, 1'b0);
    hang_pc = body_pc(b_exit, 0);
    tmo = TimeoutW'(timeout);
    trace_begin();
    walk(blk[b_guard].base);
    check = sig_pass_at[sig_pass_at.size()-1];
    idle(timeout + 8);
    ref_timeout(timeout);
    if (timeout == 0) begin
      if (ref_src_cycle >= 0) begin
        fail("timeout disabled: reference fires");
      end
      idle(200);
      play("timeout disabled");
      return;
    end
    if ((ref_cls != int'(ErrTimeout)) || (ref_src_cycle + 1 != check + timeout + 2)) begin
      fail($sformatf(
           "timeout hang: reference %0d at %0d, check at %0d", ref_cls, ref_src_cycle, check));
    end
    recover(rec_pc());
    idle(TailCycles);
    play($sformatf("timeout hang %0d", timeout));
  endtask

  // A corrupted jump target: caught at the target's SIGS, err_o at t+4
  task automatic t_wrong_successor();
    int t;
    int wrong;
    prog_main();
    wrong = -1;
    foreach (blk[j]) begin
      if ((wrong < 0) && (j != b_join) && (j != b_exit) && !ref_sig_ok(
              blk[b_exit].s, blk[b_exit].a, blk[j].d, blk[j].s
          )) begin
        wrong = j;
      end
    end
    knobs_clear();
    plan_main(1'b0, 1, 1'b1);
    force_next[end_pc(b_exit)] = blk[wrong].base;
    tmo = 100;
    trace_begin();
    walk(blk[b_guard].base);
    if (ref_cls != int'(ErrSignature)) begin
      fail("wrong successor: reference does not find a signature error");
    end
    t = 0;
    foreach (tr[k]) begin
      if (tr[k].exec.blk_end && tr[k].exec.taken && (int'(tr[k].exec.pc) == end_pc(b_exit))) begin
        t = k;
      end
    end
    recover(rec_pc());
    if (exp_err_cycle != t + 4) begin
      fail($sformatf(
           "wrong successor: error expected at %0d, block end executed at %0d", exp_err_cycle, t));
    end
    idle(TailCycles);
    play("wrong successor");
  endtask

  // Jump into the middle of a block: a body word where SIGD is due
  task automatic t_jump_mid_block();
    prog_main();
    knobs_clear();
    plan_main(1'b0, 1, 1'b1);
    force_next[end_pc(b_exit)] = body_pc(b_wait, 1);
    tmo = 100;
    trace_begin();
    walk(blk[b_guard].base);
    if (ref_cls != int'(ErrEnterExit)) begin
      fail("jump mid-block: reference does not find an enter-exit error");
    end
    recover(rec_pc());
    idle(TailCycles);
    play("jump into a body");
  endtask

  // Header words out of order, missing, or inside a body
  task automatic t_header_order(int variant);
    int base;
    logic [31:0] w;
    prog_main();
    base = blk[b_exit].base;
    unique case (variant)
      0: begin
        w = mem[base];
        mem[base] = mem[base+1];
        mem[base+1] = w;
      end
      1: begin
        w = mem[base+1];
        mem[base+1] = mem[base+2];
        mem[base+2] = w;
      end
      2: mem[body_pc(b_loop, 1)] = make_hdr(OpSigA, '0, 16'h1234);
      default: mem[body_pc(b_loop, 2)] = make_hdr(OpSigD, '0, 16'h1234);
    endcase
    knobs_clear();
    plan_main(1'b0, 1, 1'b1);
    tmo = 100;
    trace_begin();
    walk(blk[b_guard].base);
    if (ref_cls != int'(ErrEnterExit)) begin
      fail($sformatf("header order %0d: reference finds class %0d", variant, ref_cls));
    end
    recover(rec_pc());
    idle(TailCycles);
    play($sformatf("header order %0d", variant));
  endtask

  // L one too large (caught at the block end) or one too small (caught early)
  task automatic t_body_len(int delta);
    int pc;
    insn_hdr_t h;
    prog_main();
    pc = blk[b_exit].base + 1;
    h = insn_hdr_t'(mem[pc]);
    mem[pc] = make_hdr(OpSigS, 10'(int'(h.body_len) + delta), h.value);
    knobs_clear();
    plan_main(1'b0, 1, 1'b1);
    tmo = 100;
    trace_begin();
    walk(blk[b_guard].base);
    if ((ref_cls != int'(ErrBlockLen)) || (int'(tr[ref_src_cycle].word.pc) != ((delta > 0) ? end_pc(
            b_exit
        ) : body_pc(
            b_exit, 0
        )))) begin
      fail($sformatf("body length %0d: reference finds class %0d", delta, ref_cls));
    end
    recover(rec_pc());
    idle(TailCycles);
    play($sformatf("body length %s%0d", (delta > 0) ? "+" : "-", (delta > 0) ? delta : -delta));
  endtask

  // Recursion five deep overflows; a return at depth 0 underflows
  task automatic t_stack(bit overflow);
    int b_top, b_rec_sub, b_after;
    prog_clear();
    org('h000);
    if (overflow) begin
      b_top = add_blk(1, EndCall, 2, 1);
      b_after = add_blk(1, EndHalt);
      b_rec_sub = add_blk(1, EndCall, 2);
      void'(add_blk(1, EndRet));
    end else begin
      b_top   = add_blk(1, EndJmp, 1, 1);
      b_after = add_blk(2, EndRet);
    end
    b_rec = add_blk(2, EndWaitT, -1, 1);
    b_rec_end = add_blk(1, EndHalt);
    build();
    knobs_clear();
    tmo = 100;
    trace_begin();
    walk(blk[b_top].base);
    if (ref_cls != int'(ErrStack)) begin
      fail("stack: reference does not find a stack error");
    end
    recover(rec_pc());
    idle(TailCycles);
    play(overflow ? "stack overflow" : "stack underflow");
  endtask

  // The sequencer's depth differs for one cycle
  task automatic t_depth_mismatch();
    int k;
    prog_main();
    knobs_clear();
    plan_main(1'b0, 1, 1'b1);
    tmo = 100;
    trace_begin();
    walk(blk[b_guard].base);
    fill_depth();
    k = 0;
    foreach (tr[i]) begin
      if ((k == 0) && (tr[i].exec.depth == 2)) begin
        k = i + 1;
      end
    end
    tr[k].depth_force = 5;
    ref_error(k, ErrStack, 0);
    fill_pc();
    ref_pc = int'(tr[k].exec.pc);
    recover(rec_pc());
    idle(TailCycles);
    play("depth mismatch");
  endtask

  // Parity, undefined opcode and PC range
  task automatic t_word_fault(int variant);
    int pc;
    string name;
    prog_main();
    knobs_clear();
    plan_main(1'b0, 1, 1'b1);
    tmo = 100;
    unique case (variant)
      0: begin
        pc = body_pc(b_loop, 2);
        mem[pc][7] = !mem[pc][7];
        name = "parity in a body word";
      end
      1: begin
        pc = blk[b_exit].base + 1;
        mem[pc][20] = !mem[pc][20];
        name = "parity in SIGS";
      end
      2: begin
        pc = body_pc(b_join, 1);
        mem[pc] = make_word(OpIllegal15, 26'h155);
        name = "undefined opcode";
      end
      3: begin
        pc = body_pc(b_join, 0);
        pc_alias[pc] = 'hA00;
        name = "PC beyond the overlay";
      end
      default: begin
        pc = body_pc(b_join, 0);
        pc_alias[pc] = 'h900;
        exp_in_patched = 1'b1;
        name = "PC in the overlay window";
      end
    endcase
    trace_begin();
    walk(blk[b_guard].base);
    if (ref_src_cycle >= 0) begin
      recover(rec_pc());
    end
    idle(TailCycles);
    play(name);
  endtask

  // Result writes per block: 16 pass, 17 raise a window error
  task automatic t_block_writes(int writes);
    int b_w;
    int k;
    int nth;
    prog_clear();
    org('h000);
    b_w = add_blk(writes + 2, EndJmp, 1, 1, writes);
    void'(add_blk(1, EndHalt));
    b_rec = add_blk(2, EndWaitT, -1, 1);
    b_rec_end = add_blk(1, EndHalt);
    build();
    knobs_clear();
    tmo = 100;
    trace_begin();
    walk(blk[b_w].base);
    if (writes > BlockWriteLimit) begin
      nth = 0;
      foreach (tr[i]) begin
        if (tr[i].exec.buf_write) begin
          nth++;
          if (nth == BlockWriteLimit + 1) begin
            k = i;
          end
        end
      end
      ref_error(k, ErrWindow, int'(tr[k].exec.pc));
      fill_pc();
      ref_pc = int'(tr[k].exec.pc);
      recover(rec_pc());
    end
    idle(TailCycles);
    play($sformatf("%0d result writes in a block", writes));
  endtask

  // Errors from other units, one at a time, at a body word of the loop
  task automatic t_external(err_class_e cls);
    int k;
    prog_main();
    knobs_clear();
    plan_main(1'b0, 2, 1'b1);
    tmo = 100;
    trace_begin();
    walk(blk[b_guard].base);
    k = 0;
    foreach (tr[i]) begin
      if ((k == 0) && tr[i].word.valid && (int'(tr[i].word.pc) == body_pc(b_join, 1))) begin
        k = i;
      end
    end
    unique case (cls)
      ErrCapture: tr[k].cap = 1'b1;
      ErrDfi:     tr[k].dfi = 1'b1;
      ErrRefresh: tr[k].refr = 1'b1;
      ErrAbort:   tr[k].abort = 1'b1;
      ErrWindow:  tr[k].win = 1'b1;
      default:    tr[k].exec.buf_overflow = 1'b1;
    endcase
    fill_pc();
    ref_error(k, (cls == ErrNone) ? ErrWindow : cls, int'(tr[k].exec.pc));
    recover(rec_pc());
    idle(TailCycles);
    play($sformatf("external %s", (cls == ErrNone) ? "buffer overflow" : cls.name()));
  endtask

  // Several sources in one cycle, and sources in the pulse cycle
  task automatic t_priority();
    int k;
    prog_main();
    knobs_clear();
    plan_main(1'b0, 2, 1'b1);
    mem[body_pc(b_join, 1)][3] = !mem[body_pc(b_join, 1)][3];
    tmo = 100;
    trace_begin();
    walk(blk[b_guard].base);
    k = ref_src_cycle;
    tr[k].cap = 1'b1;
    tr[k].abort = 1'b1;
    tr[k].dfi = 1'b1;
    exp_cnt[ErrCapture]++;
    exp_cnt[ErrAbort]++;
    exp_cnt[ErrDfi]++;
    // In the pulse cycle: counted, no second pulse
    slot(k + 2);
    tr[k+1].refr = 1'b1;
    tr[k+1].win  = 1'b1;
    exp_cnt[ErrRefresh]++;
    exp_cnt[ErrWindow]++;
    recover(rec_pc());
    idle(TailCycles);
    play("priority and absorption");
  endtask

  // Overlay program entered by a mid-block redirect, back into the ROM
  int b_src, b_mid, b_ovl, b_ovl2, b_back;

  function automatic void prog_overlay();
    prog_clear();
    org('h000);
    b_src = add_blk(5, EndJmp, 1, 1);
    b_mid = add_blk(1, EndHalt);
    b_back = add_blk(2, EndWaitE);
    b_halt = add_blk(1, EndHalt);
    b_rec = add_blk(2, EndWaitT, -1, 1);
    b_rec_end = add_blk(1, EndHalt);
    org('h800);
    b_ovl  = add_blk(3, EndBr, 2);
    b_ovl2 = add_blk(1, EndJmp, 2, 0, 0, 0);
    add_redirect(b_src, 2, b_ovl);
    build();
  endfunction

  task automatic t_redirect(int variant);
    int first_ovl;
    int commit;
    string name;
    prog_overlay();
    knobs_clear();
    tmo = 100;
    plan[end_pc(b_ovl)] = '{1'b0};
    unique case (variant)
      0: name = "redirect";
      1: begin
        redirect_extra[body_pc(b_src, 2)] = 1;
        name = "redirect with a wrong offset";
      end
      2: begin
        cam[body_pc(b_src, 2)].sig ^= 16'h0100;
        name = "redirect with a wrong source signature";
      end
      default: begin
        cam[body_pc(b_src, 2)].ovl_pc = body_pc(b_ovl, 0);
        name = "redirect onto a body word";
      end
    endcase
    trace_begin();
    walk(blk[b_src].base);
    if (variant == 0) begin
      if (ref_src_cycle >= 0) begin
        fail("redirect: reference finds an error in the clean stream");
      end
      // Sticky from the first overlay word until the checkpoint that commits
      // the job's end (the ROM block after the overlay)
      first_ovl = -1;
      foreach (tr[k]) begin
        if ((first_ovl < 0) && tr[k].word.valid && (int'(tr[k].word.pc) >= 'h800)) begin
          first_ovl = k;
        end
      end
      commit = -1;
      foreach (sig_pass_at[i]) begin
        if (int'(tr[sig_pass_at[i]].word.pc) == blk[b_back].base + 1) begin
          commit = sig_pass_at[i];
        end
      end
      for (int k = 1; k <= first_ovl; k++) begin
        exp_patched[k] = exp_in_patched;
      end
      for (int k = first_ovl + 1; k <= commit; k++) begin
        exp_patched[k] = PatchEnable;
      end
      idle(TailCycles);
      for (int k = commit + 1; k < tr.size(); k++) begin
        exp_patched[k] = 1'b0;
      end
      exp_consec = 0;
      exp_in_patched = 1'b0;
    end else begin
      exp_in_patched = 1'b1;
      recover(rec_pc());
      idle(TailCycles);
    end
    play(name);
  endtask

  // In a build without the overlay the redirected word is an illegal PC
  task automatic t_no_overlay();
    prog_overlay();
    knobs_clear();
    tmo = 100;
    trace_begin();
    walk(blk[b_src].base);
    if (ref_cls != int'(ErrIllegal)) begin
      fail("no overlay: reference does not flag the overlay PC");
    end
    recover(rec_pc());
    idle(TailCycles);
    play("overlay PC without the overlay");
  endtask

  // Unit registers after the tests
  task automatic t_ureg();
    ureg_expect(CfcIdxConsecutive, 32'(exp_consec), "consecutive errors");
    ureg_expect(CfcIdxLastClass, 32'(exp_last_cls), "last class");
    ureg_expect(CfcIdxLastPc, 32'(exp_last_pc), "last PC");
    ureg_expect(CfcIdxInPatched, 32'(exp_in_patched), "in patched");
    for (int k = 0; k < NumErrClasses; k++) begin
      ureg_expect(CfcIdxCount0 + 12'(k), 32'(exp_cnt[k]), $sformatf("count %0d", k));
    end
    ureg_expect(12'h0FF, '0, "unassigned index");

    // Writes and other spaces get no answer
    @(posedge clk);
    #1;
    ureg_req <= '{
        valid: 1'b1,
        write: 1'b1,
        addr: '{space: SpaceCfc, index: CfcIdxLastClass},
        wdata: 32'hFFFF_FFFF
    };
    @(posedge clk);
    #1;
    ureg_req <= '{
        valid: 1'b1,
        write: 1'b0,
        addr: '{space: SpaceSeq, index: CfcIdxLastClass},
        wdata: '0
    };
    @(negedge clk);
    if (ureg_rsp != '0) begin
      fail("unit register write answered");
    end
    @(posedge clk);
    #1;
    ureg_req <= '0;
    @(negedge clk);
    if (ureg_rsp != '0) begin
      fail("read of another space answered");
    end
    ureg_expect(CfcIdxLastClass, 32'(exp_last_cls), "last class after a write");
  endtask

  // Reset in the middle of a stream, with a read in the first cycle after it
  task automatic t_reset_mid();
    prog_main();
    knobs_clear();
    plan_main(1'b1, 0, 1'b1);
    tmo = 100;
    trace_begin();
    walk(blk[b_guard].base);
    fill_pc();
    fill_depth();
    for (int k = 0; k < 30; k++) begin
      @(posedge clk);
      #1;
      drive(tr[k]);
    end
    @(posedge clk);
    #1;
    rst_n <= 1'b0;
    #2;
    if (err.valid || chkpt || in_patched || (stat.count != '0) || stat.logged) begin
      fail("reset: outputs not cleared");
    end
    drive(idle_cyc());
    repeat (2) @(posedge clk);
    #1;
    rst_n <= 1'b1;
    ureg_req <= '{
        valid: 1'b1,
        write: 1'b0,
        addr: '{space: SpaceCfc, index: CfcIdxCount0 + 12'(ErrSignature)},
        wdata: '0
    };
    @(posedge clk);
    #1;
    ureg_req <= '0;
    @(negedge clk);
    if (!ureg_rsp.valid || (ureg_rsp.rdata != '0)) begin
      fail("reset: read in the first cycle after reset not answered with zero");
    end
    for (int k = 0; k < NumErrClasses; k++) begin
      exp_cnt[k] = 0;
    end
    exp_consec = 0;
    exp_last_cls = 0;
    exp_last_pc = 0;
    exp_in_patched = 1'b0;
    exp_logged = 1'b0;

    knobs_clear();
    plan_main(1'b0, 1, 1'b1);
    trace_begin();
    walk(blk[b_guard].base);
    idle(TailCycles);
    play("after reset");
  endtask

  // A capture error held high: a pulse every other cycle, every cycle counted,
  // and both the class counter and the consecutive count saturate
  task automatic t_saturate();
    int   pulses;
    cyc_t c;
    c = idle_cyc();
    c.cap = 1'b1;
    pulses = 0;
    for (int k = 0; k < 2 * 65536 + 8; k++) begin
      @(posedge clk);
      #1;
      drive(c);
      @(negedge clk);
      if (err.valid) begin
        pulses++;
        if (err.cls != ErrCapture) begin
          fail($sformatf("saturate: class %s", err.cls.name()));
        end
      end
      if (chkpt) begin
        fail("saturate: checkpoint while recovering");
      end
    end
    @(posedge clk);
    #1;
    drive(idle_cyc());
    repeat (2) @(negedge clk);
    if (pulses != 65536 + 4) begin
      fail($sformatf("saturate: %0d pulses", pulses));
    end
    exp_cnt[ErrCapture] = 65535;
    exp_consec = 65535;
    exp_last_cls = int'(ErrCapture);
    exp_last_pc = 0;
    if (!exp_logged) begin
      exp_logged = 1'b1;
      exp_first_cls = int'(ErrCapture);
      exp_first_pc = 0;
    end
    check_counts("saturate");
    $display("[%0t] saturate: %0d pulses", $time, pulses);
  endtask

  // Random programs: a chain of blocks with random branches, clean
  task automatic t_random(int blocks);
    int b[$];
    prog_clear();
    org('h000);
    for (int i = 0; i < blocks; i++) begin
      end_e kind;
      int   target;
      kind = end_e'($urandom_range(2));
      if (i == blocks - 1) begin
        kind = EndHalt;
      end else if ($urandom_range(4) == 0) begin
        kind = EndWaitT;
      end
      target = (kind inside {EndJmp, EndBr}) ?
          $urandom_range(blocks - 1, i + 1) : (kind == EndLoop) ? i : -1;
      b.push_back(add_blk($urandom_range(6, 1), kind, target, i == 0, $urandom_range(2)));
    end
    build();
    knobs_clear();
    foreach (blk[i]) begin
      if (blk[i].kind inside {EndBr, EndLoop}) begin
        repeat (3) plan[end_pc(i)].push_back(1'($urandom()));
        plan[end_pc(i)].push_back(1'b0);
      end
      if ($urandom_range(3) == 0) begin
        stall_at[body_pc(i, 0)] = $urandom_range(4);
      end
    end
    tmo = 40;
    trace_begin();
    walk(0, 2000);
    idle(TailCycles);
    ref_timeout(40);
    if (ref_src_cycle >= 0) begin
      fail($sformatf("random: reference finds %0d at %0d", ref_cls, ref_src_cycle));
    end
    play($sformatf("random program of %0d blocks", b.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Block-end tags, idle waits and the event wait bound
  // ---------------------------------------------------------------------------

  end_e tagged_ends[7] = '{EndJmp, EndBr, EndLoop, EndCall, EndRet, EndWaitE, EndHalt};

  function automatic int main_block_of(end_e kind);
    unique case (kind)
      EndJmp:   return b_exit;
      EndBr:    return b_guard;
      EndLoop:  return b_loop;
      EndCall:  return b_join;
      EndRet:   return b_leaf;
      EndWaitE: return b_wait;
      default:  return b_halt;
    endcase
  endfunction

  // One tag bit flipped, parity kept: BLOCK_LEN at that block end
  task automatic t_tag(end_e kind);
    int pc;
    int bit_index;
    prog_main();
    pc = end_pc(main_block_of(kind));
    bit_index = 12 + $urandom_range(TagW - 1);
    mem[pc][bit_index] = !mem[pc][bit_index];
    mem[pc] = with_parity(mem[pc]);
    knobs_clear();
    plan_main(1'b0, 1, 1'b1);
    tmo = 100;
    trace_begin();
    walk(blk[b_guard].base);
    if ((ref_cls != int'(ErrBlockLen)) || (ref_pc != pc)) begin
      fail($sformatf("tag of %s: reference finds class %0d at %03h", kind.name(), ref_cls, ref_pc));
    end
    recover(rec_pc());
    idle(TailCycles);
    play($sformatf("tag of %s", kind.name()));
  endtask

  // A fetch upset lands on the block end of another block at the same body
  // position. The body count passes and only the tag catches it.
  task automatic t_tag_alias(int variant);
    int from_pc;
    int to_blk;
    int from_blk;
    int tries;
    string name;
    tries = 0;
    do begin
      prog_main();
      unique case (variant)
        0: begin
          from_blk = b_guard;
          to_blk = b_join;
          name = "a CALL";
        end
        1: begin
          from_blk = b_guard;
          to_blk = b_leaf;
          name = "a RET";
        end
        2: begin
          from_blk = b_join;
          to_blk = b_wait;
          name = "a WAITE";
        end
        default: begin
          from_blk = b_call2;
          to_blk = b_exit;
          name = "a JMP";
        end
      endcase
      tries++;
    end while ((blk[from_blk].s[TagW-1:0] == blk[to_blk].s[TagW-1:0]) && (tries < 16));
    if (blk[from_blk].body != blk[to_blk].body) begin
      $fatal(1, "tag alias: blocks %0d and %0d differ in length", from_blk, to_blk);
    end
    from_pc = body_pc(from_blk, blk[from_blk].body - 1);
    knobs_clear();
    plan_main(1'b0, 1, 1'b1);
    upset[from_pc] = end_pc(to_blk);
    tmo = 100;
    trace_begin();
    walk(blk[b_guard].base);
    if ((ref_cls != int'(ErrBlockLen)) || (ref_pc != end_pc(to_blk))) begin
      fail($sformatf("tag alias: reference finds class %0d at %03h", ref_cls, ref_pc));
    end
    recover(rec_pc());
    idle(TailCycles);
    play($sformatf("upset onto %s of another block", name));
  endtask

  // Blocks of a header and a block end only, entered by a jump, a branch, a
  // call, a return and optionally a mid-block redirect. Every tag is compared
  // two cycles after its SIGS loaded Sreg.
  task automatic t_short_blocks(bit with_redirect);
    int b_top, b_a, b_b, b_w, b_c, b_end, b_s1, b_s2, b_s3, b_o;
    prog_clear();
    org('h000);
    b_top = add_blk(0, EndJmp, 1, 1);
    b_a = add_blk(0, EndCall, 6);
    b_b = add_blk(0, EndBr, 1);
    b_w = add_blk(with_redirect ? 1 : 0, EndWaitE);
    b_c = add_blk(0, EndCall, 7);
    b_end = add_blk(0, EndHalt);
    b_s1 = add_blk(0, EndRet);
    b_s2 = add_blk(0, EndCall, 6);
    b_s3 = add_blk(0, EndRet);
    b_rec = add_blk(2, EndWaitT, -1, 1);
    b_rec_end = add_blk(1, EndHalt);
    if (with_redirect) begin
      org('h800);
      b_o = add_blk(0, EndJmp, b_c);
      add_redirect(b_w, 1, b_o);
    end
    build();
    knobs_clear();
    plan[end_pc(b_b)] = '{1'b1, 1'b0};
    tmo = 100;
    trace_begin();
    walk(blk[b_top].base);
    idle(TailCycles);
    ref_timeout(100);
    if (ref_src_cycle >= 0) begin
      fail($sformatf("short blocks: reference finds %0d at %0d", ref_cls, ref_src_cycle));
    end
    play(with_redirect ? "shortest blocks with a redirect" : "shortest blocks");
    if (with_redirect) begin
      exp_in_patched = 1'b1;
    end
  endtask

  // An idle wait in and around the protected range, and in the overlay
  task automatic t_idle_wait(int variant);
    int b_top, b_idle, base;
    string name;
    unique case (variant)
      0: begin
        base = 'h20;
        name = "idle wait inside the protected range";
      end
      1: begin
        base = int'(ProtLo) - 4;
        name = "idle wait at the first protected word";
      end
      2: begin
        base = int'(ProtHi) - 4;
        name = "idle wait at the last protected word";
      end
      3: begin
        base = int'(ProtLo) - 5;
        name = "idle wait below the protected range";
      end
      4: begin
        base = int'(ProtHi) - 3;
        name = "idle wait above the protected range";
      end
      default: begin
        base = 'h800;
        name = "idle wait in the overlay";
      end
    endcase
    prog_clear();
    org('h000);
    b_top = add_blk(0, EndJmp, 1, 1);
    org(base);
    b_idle = add_blk(1, EndWaitE);
    b_halt = add_blk(1, EndHalt);
    org('h100);
    b_rec = add_blk(2, EndWaitT, -1, 1);
    b_rec_end = add_blk(1, EndHalt);
    blk[b_idle].idle = 1'b1;
    build();
    knobs_clear();
    wlim = WaitW'(20);
    wait_len = 3 * int'(wlim);
    tmo = 100;
    trace_begin();
    walk(blk[b_top].base);
    if (variant <= 2) begin
      if (ref_src_cycle >= 0) begin
        fail($sformatf("%s: reference finds %0d at %0d", name, ref_cls, ref_src_cycle));
      end
    end else begin
      if ((ref_cls != int'(ErrIllegal)) || (ref_pc != end_pc(b_idle))) begin
        fail($sformatf("%s: reference finds class %0d at %03h", name, ref_cls, ref_pc));
      end
      if (base >= 'h800) begin
        exp_in_patched = 1'b1;
      end
      recover(rec_pc());
    end
    idle(TailCycles);
    play(name);
  endtask

  // WAITE bound: a wait of exactly the limit passes, one cycle more times out
  // with the WAITE's PC, and a limit of 0 never fires
  task automatic t_wait_limit(int variant, int limit);
    int begin_at;
    string name;
    prog_main();
    knobs_clear();
    plan_main(1'b0, 1, 1'b1);
    wlim = WaitW'(limit);
    unique case (variant)
      0: begin
        wait_len = limit;
        name = $sformatf("event wait of %0d cycles, limit %0d", wait_len, limit);
      end
      1: begin
        wait_len = limit + 1;
        name = $sformatf("event wait of %0d cycles, limit %0d", wait_len, limit);
      end
      2: begin
        wait_len = 3 * limit;
        name = $sformatf("event wait of %0d cycles, limit %0d", wait_len, limit);
      end
      default: begin
        wait_len = 5000;
        name = $sformatf("event wait of %0d cycles, limit disabled", wait_len);
      end
    endcase
    tmo = 100;
    trace_begin();
    walk(blk[b_guard].base);
    begin_at = -1;
    foreach (tr[k]) begin
      if ((begin_at < 0) && tr[k].exec.wait_begin && (int'(tr[k].exec.pc) == end_pc(b_wait))) begin
        begin_at = k;
      end
    end
    if ((variant == 1) || (variant == 2)) begin
      if ((ref_cls != int'(ErrTimeout)) || (ref_pc != end_pc(b_wait)) ||
          (ref_src_cycle != begin_at + limit)) begin
        fail($sformatf("%s: reference finds class %0d at %03h in cycle %0d, wait began in %0d",
                       name, ref_cls, ref_pc, ref_src_cycle, begin_at));
      end
      recover(rec_pc());
    end else if (ref_src_cycle >= 0) begin
      fail($sformatf("%s: reference finds %0d at %0d", name, ref_cls, ref_src_cycle));
    end
    idle(TailCycles);
    play(name);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    failures = 0;
    // Released resets fall in the update region of time zero, so every flop sees the edge
    rst_n <= 1'b0;
    cfg = '{
        timeout: 16'd100,
        wait_limit: WaitW'(DefaultWaitLimit),
        retry_limit: 8'd3,
        err_limit: 8'd4
    };
    word = '0;
    exec_ev = '0;
    cap_err = 1'b0;
    dfi_err = 1'b0;
    ref_err = 1'b0;
    win_err = 1'b0;
    abort = 1'b0;
    ureg_req = '0;
    for (int k = 0; k < NumErrClasses; k++) begin
      exp_cnt[k] = 0;
    end
    exp_consec = 0;
    exp_last_cls = 0;
    exp_last_pc = 0;
    exp_in_patched = 1'b0;
    exp_logged = 1'b0;
    tmo = 100;
    wlim = WaitW'(DefaultWaitLimit);
    repeat (3) @(posedge clk);
    #1;
    rst_n <= 1'b1;

    if (!PatchEnable) begin
      t_clean(1'b0, 2, 30, 1'b1);
      t_no_overlay();
      for (int v = 0; v < 5; v++) begin
        t_idle_wait(v);
      end
      t_ureg();
    end else begin
      t_clean(1'b0, 3, 30, 1'b0);
      t_clean(1'b1, 0, 30, 1'b0);
      t_clean(1'b0, 2, 30, 1'b1);
      t_timeout_boundary();
      t_timeout_hang(20);
      t_timeout_hang(0);
      t_wrong_successor();
      t_jump_mid_block();
      for (int v = 0; v < 4; v++) begin
        t_header_order(v);
      end
      t_body_len(1);
      t_body_len(-1);
      t_stack(1'b1);
      t_stack(1'b0);
      t_depth_mismatch();
      for (int v = 0; v < 5; v++) begin
        t_word_fault(v);
      end
      t_block_writes(BlockWriteLimit);
      t_block_writes(BlockWriteLimit + 1);
      t_external(ErrWindow);
      t_external(ErrNone);
      t_external(ErrCapture);
      t_external(ErrDfi);
      t_external(ErrRefresh);
      t_external(ErrAbort);
      t_priority();
      t_ureg();
      for (int v = 0; v < 4; v++) begin
        t_redirect(v);
      end
      t_ureg();
      t_redirect(0);
      t_ureg();
      t_saturate();
      t_ureg();
      for (int k = 0; k < 4; k++) begin
        t_random(12);
      end
      foreach (tagged_ends[i]) begin
        t_tag(tagged_ends[i]);
      end
      for (int v = 0; v < 4; v++) begin
        t_tag_alias(v);
      end
      t_short_blocks(1'b0);
      t_short_blocks(1'b1);
      for (int v = 0; v < 6; v++) begin
        t_idle_wait(v);
      end
      t_wait_limit(0, 40);
      t_wait_limit(1, 40);
      t_wait_limit(2, 40);
      t_wait_limit(1, 1);
      t_wait_limit(3, 0);
      t_ureg();
      t_reset_mid();
      t_ureg();
    end

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d failures", failures);
    end
    $finish;
  end

endmodule
