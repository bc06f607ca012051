// Command engine internal types

package cpt_dce_pkg;

  import cpt_pkg::*;

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = 2;
  localparam int unsigned QueueCntW = 3;
  localparam int unsigned BurstCntW = 8;
  localparam int unsigned NumBankGroups = 4;
  localparam int unsigned RowW = 17;
  localparam int unsigned MaxOwed = 8;
  localparam int unsigned OwedW = 4;
  localparam int unsigned WinLenW = 16;
  localparam int unsigned BoundW = 16;
  localparam int unsigned ColW = 7;

  // Cycles from the issue decision to the command on the PHY side
  localparam int unsigned IssueDelay = 2;

  // DFI PHY-master and update types: training asks for the longest interval the
  // controller has programmed, tracking and updates for the shortest
  localparam logic [1:0] PhymstrTypeLong = 2'b11;
  localparam logic [1:0] PhymstrTypeShort = 2'b00;
  localparam logic [1:0] PhyupdTypeShort = 2'b00;

  // DDR4 commands the engine can drive; a leveling pulse occupies a command slot
  // but leaves the pins deselected
  typedef enum logic [2:0] {
    CmdAct    = 3'd0,
    CmdPre    = 3'd1,
    CmdPreAll = 3'd2,
    CmdRef    = 3'd3,
    CmdMrs    = 3'd4,
    CmdRd     = 3'd5,
    CmdWr     = 3'd6,
    CmdLvl    = 3'd7
  } dce_cmd_e;

  // One decided command; bank is {bg, ba}, or {0, MR number} for MRS, and addr
  // is the row for ACT, the value for MRS and the column for RD and WR
  typedef struct packed {
    logic        valid;
    dce_cmd_e    cmd;
    logic [3:0]  bank;
    logic [17:0] addr;
    desc_t       desc;
  } dce_slot_t;

  typedef enum logic [1:0] {
    WinStIdle    = 2'd0,
    WinStPending = 2'd1,
    WinStGranted = 2'd2
  } dce_win_state_e;

  // Timing gates, one flag per class of next command
  typedef struct packed {
    logic                     act;
    logic                     pre;
    logic                     refresh;
    logic                     mrs;
    logic                     level;
    logic [NumBankGroups-1:0] rd;
    logic [NumBankGroups-1:0] wr;
    logic                     settle;
    logic                     window_end;
  } dce_gate_t;

  function automatic logic is_dram_op(dce_op_e op);
    return !(op inside {DceHoldSet, DceHoldClr, DceRelease});
  endfunction

  // DDR4 truth table; phases other than the command phase stay deselected
  function automatic dfi_cmd_t encode_cmd(dce_cmd_e cmd, logic [3:0] bank, logic [17:0] addr);
    dfi_cmd_t pins;
    pins = DfiDeselect;
    pins.cs_n = 1'b0;
    pins.address = '0;
    pins.bg = bank[3:2];
    pins.ba = bank[1:0];
    case (cmd)
      CmdAct: begin
        pins.act_n   = 1'b0;
        pins.address = addr;
      end
      CmdMrs: begin
        pins.address[13:0] = addr[13:0];
      end
      CmdRef: begin
        pins.address[AddrWeN] = 1'b1;
        pins.bg = '0;
        pins.ba = '0;
      end
      CmdPre: begin
        pins.address[AddrCasN] = 1'b1;
      end
      CmdPreAll: begin
        pins.address[AddrCasN] = 1'b1;
        pins.address[AddrAp] = 1'b1;
        pins.bg = '0;
        pins.ba = '0;
      end
      // A12 high keeps BL8 when MR0 selects on-the-fly burst length
      CmdWr: begin
        pins.address[9:0] = addr[9:0];
        pins.address[AddrRasN] = 1'b1;
        pins.address[12] = 1'b1;
      end
      CmdRd: begin
        pins.address[9:0] = addr[9:0];
        pins.address[AddrRasN] = 1'b1;
        pins.address[AddrWeN] = 1'b1;
        pins.address[12] = 1'b1;
      end
      default: begin
        pins = DfiDeselect;
      end
    endcase
    return pins;
  endfunction

endpackage
