// Sequencer types shared by its fetch, decode and execute stages

package cpt_seq_pkg;

  import cpt_pkg::*;

  // What execute does with a decoded word
  typedef enum logic [4:0] {
    ExNop      = 5'd0,
    ExSigA     = 5'd1,
    ExAlu      = 5'd2,
    ExLi       = 5'd3,
    ExMovrSeq  = 5'd4,
    ExMovrUnit = 5'd5,
    ExMovwSeq  = 5'd6,
    ExMovwUnit = 5'd7,
    ExMovwPhy  = 5'd8,
    ExRamRd    = 5'd9,
    ExBufWr    = 5'd10,
    ExDce      = 5'd11,
    ExLoop     = 5'd12,
    ExPulse    = 5'd13,
    ExHalt     = 5'd14,
    ExJmp      = 5'd15,
    ExBr       = 5'd16,
    ExBlc      = 5'd17,
    ExCall     = 5'd18,
    ExRet      = 5'd19,
    ExWaitT    = 5'd20,
    ExWaitE    = 5'd21,
    ExWinReq   = 5'd22
  } exec_op_e;

  // Flags as read at SeqIdxFlags
  typedef struct packed {
    logic grant;
    logic cap_any;
    logic cap_all;
    logic neg;
    logic zero;
  } seq_flags_t;

  localparam int unsigned FlagsW = $bits(seq_flags_t);

  // Mid-block redirect tag carried from fetch to the checker
  typedef struct packed {
    logic               redirect;
    logic [BlkOffW-1:0] offset;
    logic [SigW-1:0]    sig;
  } fetch_tag_t;

  // Address regions of the PC
  typedef enum logic [1:0] {
    RegionRom     = 2'd0,
    RegionOvl     = 2'd1,
    RegionOutside = 2'd2
  } region_e;

  function automatic region_e pc_region(logic [PcW-1:0] pc);
    if (pc < OvlBase) return RegionRom;
    if (pc <= OvlLimit) return RegionOvl;
    return RegionOutside;
  endfunction

  // One decoded word as execute takes it. Operand a carries every value taken
  // from the first register operand, already merged with the immediate and
  // zero-extended (LI, LOOP, WAITT, WAITE mask, MOVW, STAT, MRS, ACT, GRP and
  // WREQ), and the base of RRD and RWR. Execute forms the request payloads from
  // a, b and offset, so the register bypass ends in a single register. The
  // shift amount is a second copy of b[4:0] that keeps the shifter's selects
  // off the flops of b, which feed the adders.
  typedef struct packed {
    exec_op_e         op;
    logic [PcW-1:0]   pc;
    logic [PcW-1:0]   next_pc;
    logic [RegAw-1:0] rd;
    alu_func_e        func;
    logic [31:0]      a;
    logic [31:0]      b;
    logic [4:0]       shift;
    logic [ResAw-1:0] offset;
    logic [PcW-1:0]   target;
    cond_e            cond;
    logic [1:0]       lc;
    logic [11:0]      seq_index;
    logic             job_end;
    uaddr_t           uaddr;
    logic             ureg_write;
    wb_kind_e         wb_kind;
    dce_op_e          dce_op;
    logic [2:0]       dce_mr;
    logic [3:0]       dce_bank;
    phy_mask_t        phy_mask;
    win_kind_e        win_kind;
    logic             edge_start;
    sweep_mode_e      edge_mode;
    logic             track_start;
    logic             commit_arm;
    logic             idle_wait;
  } dec_t;

endpackage
