// pcalc_formal_twins: the properties proved by the formal target (tests/formal/), written
// again as concurrent assertions so that every simulation checks them on the real block:
// Wishbone slave (START's key discard included), sequencer, keypad (its key register's drops
// included), display and scan tick, plus the master the proofs assume.
// The sequencer's fault twins also check register-file data the proof leaves free.
module pcalc_formal_twins
  import pcalc_pkg::*;
#(
    parameter int DIGITS   = DIGITS_DEFAULT,
    parameter int SCAN_DIV = SCAN_DIV_DEFAULT
) (
    input logic clk_i,
    input logic rst_i,
    input logic [11:2] wb_adr_i,
    input logic [3:0] wb_sel_i,
    input logic wb_cyc_i,
    input logic wb_stb_i,
    input logic wb_we_i,
    input logic [31:0] wb_dat_i,
    input logic [31:0] wb_dat_o,
    input logic wb_ack_o,
    input logic wb_err_o,
    input logic host_side_effect,  // store request, RF write, command, W1C
    input logic running,
    input logic issue,
    input logic d_fault,
    input logic [CAUSE_W-1:0] cause,
    input logic d_valid,
    input logic [INSTR_W-1:RSVD_LSB] instr_fields,  // the D instruction word without IMM
    input logic [DIGIT_W-1:0] instr_digit_imm,  // its IMM[3:0]; IMM[7:4] has no fault condition
    input logic d_rd_bad,
    input logic d_rs_bad,
    input logic [REG_IDX_W-1:0] rd_idx_a,  // register-file read ports: rd on A, rs on B
    input logic [4*DIGITS-1:0] rd_data_a,
    input logic [REG_IDX_W-1:0] rd_idx_b,
    input logic [4*DIGITS-1:0] rd_data_b,
    input logic we_a,  // X's register writes, forwarded to D in the same clock
    input logic [REG_IDX_W-1:0] wr_idx_a,
    input logic we_b,
    input logic [REG_IDX_W-1:0] wr_idx_b,
    input logic [STACK_PTR_W-1:0] stack_count,
    input logic [3:0] kp_row_o,
    input logic [5:0] debounce,
    input logic key_valid_o,
    input logic key_avail,
    input logic key_overrun,
    input logic key_take,
    input logic key_discard,
    input logic [3:0] disp_com_o,
    input logic tick,
    input logic [SCAN_CNT_W-1:0] div_count
);

  localparam logic [STACK_PTR_W-1:0] STACK_FULL = STACK_PTR_W'(STACK_DEPTH);
  localparam logic [5:0] DEBOUNCE_FLOOR = 6'd1;
  localparam logic [SCAN_CNT_W-1:0] DIV_COUNT_LIMIT = SCAN_CNT_W'(SCAN_DIV);
  // wb_adr_i[11:10] of the program store window.
  localparam logic [1:0] PAGE_PSTORE = 2'b00;
  // Commands sit in byte lane 1 of the CSR.
  localparam int LANE_COMMAND = 1;

  // The proofs' model of the transfers accepted, from the bus alone.
  logic response;
  logic model_accept;
  logic store_read_now;
  logic model_cancel;
  logic open_q;  // an accepted transfer has had no response yet
  logic store_read_q;  // it was a program-store read
  logic answered_q;  // the last accepted transfer has had its response
  logic start_accept;  // a START accepted in this clock, from the bus and RUNNING alone

  // The D instruction decoded from the specification's tables, not the sequencer's decode.
  localparam logic [DIGIT_W-1:0] DIGIT_MAX_BCD = 4'd9;
  logic undefined_op;
  logic undefined_cnt;
  logic undefined_next;
  logic undefined_cond;
  logic reserved_bits;
  logic double_shift_same;
  logic digit_imm_over_nine;
  logic undefined_encoding;
  logic reads_rd;
  logic reads_rs;
  logic rd_file_not_bcd;  // the register-file value on port A has a digit over 9
  logic rs_file_not_bcd;
  logic rd_forwarded;  // X writes rd this clock: D sees the forwarded value, unchecked
  logic rs_forwarded;

  pcalc_spec_fault_decode u_spec_decode (
      .fields             (instr_fields),
      .digit_imm          (instr_digit_imm),
      .undefined_op       (undefined_op),
      .undefined_cnt      (undefined_cnt),
      .undefined_next     (undefined_next),
      .undefined_cond     (undefined_cond),
      .reserved_bits      (reserved_bits),
      .double_shift_same  (double_shift_same),
      .digit_imm_over_nine(digit_imm_over_nine),
      .undefined_encoding (undefined_encoding),
      .reads_rd           (reads_rd),
      .reads_rs           (reads_rs)
  );

  always_comb begin
    rd_file_not_bcd = 1'b0;
    rs_file_not_bcd = 1'b0;
    for (int i = 0; i < DIGITS; i++) begin
      rd_file_not_bcd = rd_file_not_bcd || (rd_data_a[DIGIT_W*i+:DIGIT_W] > DIGIT_MAX_BCD);
      rs_file_not_bcd = rs_file_not_bcd || (rd_data_b[DIGIT_W*i+:DIGIT_W] > DIGIT_MAX_BCD);
    end
  end

  assign rd_forwarded = (we_a && wr_idx_a == instr_fields[RD_MSB:RD_LSB])
      || (we_b && wr_idx_b == instr_fields[RD_MSB:RD_LSB]);
  assign rs_forwarded = (we_a && wr_idx_a == instr_fields[RS_MSB:RS_LSB])
      || (we_b && wr_idx_b == instr_fields[RS_MSB:RS_LSB]);

  assign response = wb_ack_o | wb_err_o;
  assign model_accept = wb_cyc_i & wb_stb_i & ~open_q & ~response & ~rst_i;
  assign store_read_now = (wb_adr_i[11:10] == PAGE_PSTORE) && !wb_we_i;
  // A master that drops CYC before the response has ended the cycle: no response may follow.
  assign model_cancel = open_q & ~response & ~wb_cyc_i;
  assign start_accept = model_accept && wb_we_i && {wb_adr_i, 2'b00} == ADDR_CSR
      && wb_sel_i[LANE_COMMAND] && wb_dat_i[CSR_START] && !running;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      open_q <= 1'b0;
      store_read_q <= 1'b0;
      answered_q <= 1'b0;
    end else if (model_accept) begin
      open_q <= 1'b1;
      store_read_q <= store_read_now;
      answered_q <= 1'b0;
    end else if (response || model_cancel) begin
      open_q <= 1'b0;
      answered_q <= 1'b1;
    end
  end

  // The master the Wishbone proofs assume: a classic one that holds its request until the
  // response, or ends the cycle early by dropping CYC.
  a_master_classic_hold :
  assert property (@(posedge clk_i) disable iff (rst_i)
      wb_cyc_i && wb_stb_i && !response |=> !wb_cyc_i || (wb_stb_i && $stable(
      wb_adr_i
  ) && $stable(
      wb_sel_i
  ) && $stable(
      wb_we_i
  ) && (!wb_we_i || $stable(
      wb_dat_i
  ))))
  else $error("Wishbone master changed a request before its response without dropping CYC");

  a_wb_ack_err_exclusive :
  assert property (@(posedge clk_i) disable iff (rst_i) !(wb_ack_o && wb_err_o))
  else $error("ACK and ERR together");

  a_wb_one_response :
  assert property (@(posedge clk_i) disable iff (rst_i) response |-> !answered_q)
  else $error("second response to one accepted transfer");

  a_wb_response_needs_transfer :
  assert property (@(posedge clk_i) disable iff (rst_i) response |-> $past(
      model_accept
  ) || (wb_ack_o && store_read_q && $past(
      model_accept, 2
  )))
  else $error("response without a transfer accepted one clock (store read: two) before");

  a_wb_response_in_time :
  assert property (@(posedge clk_i) disable iff (rst_i)
      model_accept && !store_read_now |=> response)
  else $error("no response one clock after an accepted transfer");

  a_wb_store_read_in_time :
  assert property (@(posedge clk_i) disable iff (rst_i)
      model_accept && store_read_now ##1 !response && wb_cyc_i |=> wb_ack_o)
  else $error("no ACK two clocks after an accepted program-store read with CYC held");

  a_wb_no_response_after_cyc_low :
  assert property (@(posedge clk_i) disable iff (rst_i) !wb_cyc_i |=> !response)
  else $error("ACK or ERR in a clock after an edge with CYC low");

  a_wb_cancelled_read_keeps_data :
  assert property (@(posedge clk_i) disable iff (rst_i) model_cancel && store_read_q |=> $stable(
      wb_dat_o
  ))
  else $error("wb_dat_o loaded for a cancelled program-store read");

  a_wb_err_no_side_effect :
  assert property (@(posedge clk_i) disable iff (rst_i) host_side_effect |=> !wb_err_o)
  else $error("ERR for a transfer that wrote, commanded or cleared");

  a_wb_discard_is_start :
  assert property (@(posedge clk_i) disable iff (rst_i) key_discard == start_accept)
  else $error("key discard %0b, START accepted %0b", key_discard, start_accept);

  a_useq_no_issue_halted :
  assert property (@(posedge clk_i) disable iff (rst_i) !running |-> !issue)
  else $error("issue while halted");

  a_useq_no_issue_on_fault :
  assert property (@(posedge clk_i) disable iff (rst_i) d_fault |-> !issue)
  else $error("a faulting D instruction issued");

  a_useq_stack_count_max :
  assert property (@(posedge clk_i) disable iff (rst_i) stack_count <= STACK_FULL)
  else $error("return stack holds more than four entries");

  a_useq_fault_halts :
  assert property (@(posedge clk_i) disable iff (rst_i) d_fault && running |=> !running)
  else $error("RUNNING still set the clock after a fault");

  a_useq_no_issue_undefined_op :
  assert property (@(posedge clk_i) disable iff (rst_i) undefined_op |-> !issue)
  else $error("an instruction with OP 25..31 issued");

  a_useq_no_issue_undefined_cnt :
  assert property (@(posedge clk_i) disable iff (rst_i) undefined_cnt |-> !issue)
  else $error("an instruction with CNT 15 issued");

  a_useq_no_issue_undefined_next :
  assert property (@(posedge clk_i) disable iff (rst_i) undefined_next |-> !issue)
  else $error("an instruction with NEXT 7 issued");

  a_useq_no_issue_undefined_cond :
  assert property (@(posedge clk_i) disable iff (rst_i) undefined_cond |-> !issue)
  else $error("an instruction with COND 13..15 issued");

  a_useq_no_issue_reserved_bits :
  assert property (@(posedge clk_i) disable iff (rst_i) reserved_bits |-> !issue)
  else $error("an instruction with bits 9:8 set issued");

  a_useq_no_issue_double_shift_same :
  assert property (@(posedge clk_i) disable iff (rst_i) double_shift_same |-> !issue)
  else $error("SLD or SRD naming one register as RD and RS issued");

  a_useq_no_issue_digit_imm_over_nine :
  assert property (@(posedge clk_i) disable iff (rst_i) digit_imm_over_nine |-> !issue)
  else $error("an instruction using a digit immediate over 9 issued");

  a_useq_no_issue_rd_not_bcd :
  assert property (@(posedge clk_i) disable iff (rst_i) reads_rd && d_rd_bad |-> !issue)
  else $error("an instruction issued with rd flagged non-BCD");

  a_useq_no_issue_rs_not_bcd :
  assert property (@(posedge clk_i) disable iff (rst_i) reads_rs && d_rs_bad |-> !issue)
  else $error("an instruction issued with rs flagged non-BCD");

  a_useq_undefined_halts_bad_opcode :
  assert property (@(posedge clk_i) disable iff (rst_i)
      d_valid && running && undefined_encoding |=> !running && cause[CAUSE_BAD_OPCODE])
  else $error("an undefined encoding in D did not halt with BAD_OPCODE");

  // Simulation only (the proof has no register file): the read ports carry the D
  // instruction's own fields, and a register-file operand with a digit over 9 within DIGITS
  // never issues, whatever the execute unit's bad flags say.
  a_useq_rd_read_port :
  assert property (@(posedge clk_i) disable iff (rst_i) d_valid |-> rd_idx_a == instr_fields[RD_MSB:RD_LSB])
  else $error("register read port A is not the D instruction's RD field");

  a_useq_rs_read_port :
  assert property (@(posedge clk_i) disable iff (rst_i) d_valid |-> rd_idx_b == instr_fields[RS_MSB:RS_LSB])
  else $error("register read port B is not the D instruction's RS field");

  a_useq_no_issue_rd_file_not_bcd :
  assert property (@(posedge clk_i) disable iff (rst_i)
      reads_rd && rd_file_not_bcd && !rd_forwarded |-> !issue)
  else $error("an instruction issued reading a non-BCD rd from the register file");

  a_useq_no_issue_rs_file_not_bcd :
  assert property (@(posedge clk_i) disable iff (rst_i)
      reads_rs && rs_file_not_bcd && !rs_forwarded |-> !issue)
  else $error("an instruction issued reading a non-BCD rs from the register file");

  a_keypad_rows_one_cold :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot(~kp_row_o))
  else $error("kp_row_o is not one-cold");

  // 63, the top of the range, is the 6-bit count's full scale: only the floor can break.
  a_keypad_debounce_range :
  assert property (@(posedge clk_i) disable iff (rst_i) debounce >= DEBOUNCE_FLOOR)
  else $error("debounce count left 1..63");

  a_keypad_key_valid_one_clock :
  assert property (@(posedge clk_i) disable iff (rst_i) key_valid_o |=> !key_valid_o)
  else $error("key_valid_o longer than one clock");

  a_keypad_avail_falls_only_at_drop :
  assert property (@(posedge clk_i) disable iff (rst_i)
      key_avail && !key_take && !key_discard |=> key_avail)
  else $error("KEY_AVAIL fell with no take and no discard");

  // key_valid_o is high in the clock after the edge that accepted a key.
  a_keypad_drop_keeps_only_new_key :
  assert property (@(posedge clk_i) disable iff (rst_i)
      key_take || key_discard |=> !key_avail || key_valid_o)
  else $error("KEY_AVAIL after a take or discard with no key accepted at its edge");

  a_keypad_no_overrun_at_drop :
  assert property (@(posedge clk_i) disable iff (rst_i)
      (key_take || key_discard) && !key_overrun |=> !key_overrun)
  else $error("KEY_OVERRUN rose at a take or discard");

  a_display_com_one_cold :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot(~disp_com_o))
  else $error("disp_com_o is not one-cold");

  a_scan_tick_not_consecutive :
  assert property (@(posedge clk_i) disable iff (rst_i) tick |=> !tick)
  else $error("scan tick in two consecutive clocks");

  a_scan_tick_count_below :
  assert property (@(posedge clk_i) disable iff (rst_i) div_count < DIV_COUNT_LIMIT)
  else $error("scan divider count reached SCAN_DIV");

endmodule
