// Open-bank state for the 16 banks, with a flag for rows that hold the training row

`include "cpt_assert.svh"

module cpt_dce_banks
  import cpt_pkg::*;
  import cpt_dce_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    issue_i,
    input  dce_cmd_e                issue_cmd_i,
    input  logic     [         3:0] issue_bank_i,
    input  logic                    issue_train_row_i,
    input  logic                    grant_i,
    output logic     [NumBanks-1:0] open_o,
    output logic     [NumBanks-1:0] train_row_o,
    output logic                    any_open_o
);

  logic [NumBanks-1:0] open_d;
  logic [NumBanks-1:0] open_q;
  logic [NumBanks-1:0] train_row_d;
  logic [NumBanks-1:0] train_row_q;

  // The controller hands over with every bank idle
  always_comb begin
    open_d = open_q;
    train_row_d = train_row_q;
    if (grant_i) begin
      open_d = '0;
      train_row_d = '0;
    end else if (issue_i) begin
      case (issue_cmd_i)
        CmdAct: begin
          open_d[issue_bank_i] = 1'b1;
          train_row_d[issue_bank_i] = issue_train_row_i;
        end
        CmdPre: begin
          open_d[issue_bank_i] = 1'b0;
          train_row_d[issue_bank_i] = 1'b0;
        end
        CmdPreAll: begin
          open_d = '0;
          train_row_d = '0;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      train_row_q <= '0;
    end else begin
      open_q <= open_d;
      train_row_q <= train_row_d;
    end
  end

  assign open_o = open_q;
  assign train_row_o = train_row_q;
  assign any_open_o = |open_q;

  `CPT_ASSERT(TrainRowOnlyOpen, (train_row_q & ~open_q) == '0)
  `CPT_ASSERT(NoActToOpenBank, issue_i && (issue_cmd_i == CmdAct) |-> !open_q[issue_bank_i])
  `CPT_ASSERT(NoRefWithOpenBank, issue_i && (issue_cmd_i inside {CmdRef, CmdMrs}) |-> !any_open_o)

endmodule
