// Command decoder. Symbols are registered at the input, then checked and decoded
// in the next cycle, so symbol_stb_o is one cycle after the input strobe and the
// command outputs (triggers, BCR, ECR, register and CAL commands, errors) are two
// cycles after it, in phase 2 of the symbol's crossing. Multi-symbol commands are
// assembled in a small state machine that single symbols pass without touching.

`include "nd_assert.svh"

module nd_cmd_decoder
  import nd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [       SymbolWidth-1:0] symbol_i,
    input  logic                          valid_i,
    input  logic                          lock_i,
    input  logic [       ChipIdWidth-1:0] chip_id_i,
    output logic                          symbol_stb_o,
    output logic                          trig_valid_o,
    output logic [CrossingsPerSymbol-1:0] trig_pattern_o,
    output logic [    SymbolTagWidth-1:0] trig_tag_o,
    output logic                          bcr_o,
    output logic                          ecr_o,
    output logic                          reg_write_o,
    output logic [      RegAddrWidth-1:0] reg_addr_o,
    output logic [      RegDataWidth-1:0] reg_wdata_o,
    output logic                          reg_read_o,
    output logic                          cal_o,
    output logic                          cal_digital_o,
    output logic [   SymbolDataWidth-1:0] cal_delay_o,
    output logic                          err_bad_check_o,
    output logic                          err_broken_o,
    output logic                          err_unexpected_o,
    output logic                          err_lock_loss_o
);

  localparam int unsigned AddrHighWidth = RegAddrWidth - RegAddrLowWidth;
  localparam int unsigned WdataHighWidth = RegDataWidth - SymbolDataWidth;

  typedef enum logic [1:0] {
    CmdIdle,
    CmdWrite,
    CmdRead,
    CmdCal
  } cmd_state_e;

  // First symbol of WRITE, READ and CAL
  typedef struct packed {
    logic [ChipIdWidth-1:0] chip;
    logic broadcast;
    logic [AddrHighWidth-1:0] addr_high;
  } head_data_t;

  // Lock
  // The synchronizer resets to locked, so that a symbol in the first cycle after
  // reset is taken. A lock that is low at release falls two cycles later and is
  // counted as one lock loss.
  logic lock_sync;
  logic lock_prev_q;

  nd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_lock_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (lock_i),
      .q_o   (lock_sync)
  );

  // Input register
  logic taken_q;
  logic lock_fall_q;
  nd_symbol_t symbol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q     <= 1'b0;
      lock_fall_q <= 1'b0;
      lock_prev_q <= 1'b1;
      symbol_q    <= '0;
    end else begin
      taken_q     <= valid_i && lock_sync;
      lock_fall_q <= lock_prev_q && !lock_sync;
      lock_prev_q <= lock_sync;
      if (valid_i && lock_sync) begin
        symbol_q <= symbol_i;
      end
    end
  end

  assign symbol_stb_o = taken_q;

  // Check and decode
  logic check_ok;
  head_data_t head;

  assign check_ok = (symbol_q.check == nd_symbol_crc(symbol_q[SymbolWidth-1:SymbolCheckWidth]));
  assign head = head_data_t'(symbol_q.data);

  // Command assembly
  cmd_state_e state_q, state_d;
  logic second_q, second_d;
  logic match_q, match_d;
  logic digital_q, digital_d;
  logic [AddrHighWidth-1:0] addr_high_q, addr_high_d;
  logic [RegAddrLowWidth-1:0] addr_low_q, addr_low_d;
  logic [WdataHighWidth-1:0] wdata_high_q, wdata_high_d;

  logic trig_valid_d;
  logic bcr_d;
  logic ecr_d;
  logic reg_write_d;
  logic reg_read_d;
  logic cal_d;
  logic bad_check_d;
  logic broken_d;
  logic unexpected_d;
  logic lock_loss_d;
  logic command_in_progress;

  assign command_in_progress = (state_q != CmdIdle);

  always_comb begin
    state_d = state_q;
    second_d = second_q;
    match_d = match_q;
    digital_d = digital_q;
    addr_high_d = addr_high_q;
    addr_low_d = addr_low_q;
    wdata_high_d = wdata_high_q;
    trig_valid_d = 1'b0;
    bcr_d = 1'b0;
    ecr_d = 1'b0;
    reg_write_d = 1'b0;
    reg_read_d = 1'b0;
    cal_d = 1'b0;
    bad_check_d = 1'b0;
    broken_d = 1'b0;
    unexpected_d = 1'b0;
    lock_loss_d = 1'b0;

    if (lock_fall_q) begin
      lock_loss_d = 1'b1;
      broken_d = command_in_progress;
      state_d = CmdIdle;
    end else if (taken_q && !check_ok) begin
      bad_check_d = 1'b1;
      broken_d = command_in_progress;
      state_d = CmdIdle;
    end else if (taken_q) begin
      unique case (symbol_q.code)
        SymData: begin
          unique case (state_q)
            CmdIdle: unexpected_d = 1'b1;
            CmdWrite: begin
              if (!second_q) begin
                addr_low_d = symbol_q.data[SymbolDataWidth-1-:RegAddrLowWidth];
                wdata_high_d = symbol_q.data[WdataHighWidth-1:0];
                second_d = 1'b1;
              end else begin
                reg_write_d = match_q;
                state_d = CmdIdle;
              end
            end
            CmdRead: begin
              addr_low_d = symbol_q.data[SymbolDataWidth-1-:RegAddrLowWidth];
              reg_read_d = match_q;
              state_d = CmdIdle;
            end
            CmdCal: begin
              cal_d   = match_q;
              state_d = CmdIdle;
            end
          endcase
        end
        SymTrigger: trig_valid_d = 1'b1;
        SymBcr: bcr_d = 1'b1;
        SymEcr: ecr_d = 1'b1;
        SymSync: ;
        SymWrite, SymRead, SymCal: begin
          broken_d = command_in_progress;
          second_d = 1'b0;
          match_d = (head.chip == chip_id_i) || head.broadcast;
          addr_high_d = head.addr_high;
          digital_d = symbol_q.data[AddrHighWidth-1];
          case (symbol_q.code)
            SymWrite: state_d = CmdWrite;
            SymRead:  state_d = CmdRead;
            default:  state_d = CmdCal;
          endcase
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CmdIdle;
      second_q <= 1'b0;
      match_q <= 1'b0;
      digital_q <= 1'b0;
      addr_high_q <= '0;
      addr_low_q <= '0;
      wdata_high_q <= '0;
    end else begin
      state_q <= state_d;
      second_q <= second_d;
      match_q <= match_d;
      digital_q <= digital_d;
      addr_high_q <= addr_high_d;
      addr_low_q <= addr_low_d;
      wdata_high_q <= wdata_high_d;
    end
  end

  // Output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_valid_o <= 1'b0;
      trig_pattern_o <= '0;
      trig_tag_o <= '0;
      bcr_o <= 1'b0;
      ecr_o <= 1'b0;
      reg_write_o <= 1'b0;
      reg_read_o <= 1'b0;
      reg_addr_o <= '0;
      reg_wdata_o <= '0;
      cal_o <= 1'b0;
      cal_digital_o <= 1'b0;
      cal_delay_o <= '0;
      err_bad_check_o <= 1'b0;
      err_broken_o <= 1'b0;
      err_unexpected_o <= 1'b0;
      err_lock_loss_o <= 1'b0;
    end else begin
      trig_valid_o <= trig_valid_d;
      bcr_o <= bcr_d;
      ecr_o <= ecr_d;
      reg_write_o <= reg_write_d;
      reg_read_o <= reg_read_d;
      cal_o <= cal_d;
      err_bad_check_o <= bad_check_d;
      err_broken_o <= broken_d;
      err_unexpected_o <= unexpected_d;
      err_lock_loss_o <= lock_loss_d;
      if (trig_valid_d) begin
        trig_pattern_o <= symbol_q.data[SymbolDataWidth-1-:CrossingsPerSymbol];
        trig_tag_o <= symbol_q.data[SymbolTagWidth-1:0];
      end
      if (reg_write_d) begin
        reg_addr_o  <= {addr_high_q, addr_low_q};
        reg_wdata_o <= {wdata_high_q, symbol_q.data};
      end
      if (reg_read_d) begin
        reg_addr_o <= {addr_high_q, addr_low_d};
      end
      if (cal_d) begin
        cal_digital_o <= digital_q;
        cal_delay_o   <= symbol_q.data;
      end
    end
  end

  // Assertions
  logic [5:0] command_pulses;
  assign command_pulses = {trig_valid_o, bcr_o, ecr_o, reg_write_o, reg_read_o, cal_o};

  `ND_ASSERT(one_command_per_symbol_a, $onehot0(command_pulses), clk_i, rst_ni)
  `ND_ASSERT(command_from_symbol_a, (|command_pulses) |-> $past(taken_q), clk_i, rst_ni)
  `ND_ASSERT(lock_fall_not_with_symbol_a, !(lock_fall_q && taken_q), clk_i, rst_ni)
  `ND_ASSERT(no_symbol_while_unlocked_a, (valid_i && !lock_sync) |=> !taken_q, clk_i, rst_ni)
  `ND_ASSERT(broken_only_with_cause_a, err_broken_o |-> (err_bad_check_o || err_lock_loss_o || $past
                                       (taken_q)), clk_i, rst_ni)
  `ND_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)
  `ND_ASSERT_KNOWN(pulses_known_a, command_pulses, clk_i, rst_ni)

endmodule
