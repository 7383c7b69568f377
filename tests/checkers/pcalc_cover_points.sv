// pcalc_cover_points: the test plan's functional cover points, bound into pundit_calc in
// test builds: every data operation, next-address outcome, condition value, halt cause, run
// command, Wishbone refusal and block transfer, and the keypad and display events.
module pcalc_cover_points
  import pcalc_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_i,
    // Sequencer: the D instruction's NEXT and COND fields and its fate.
    input logic [NEXT_MSB-NEXT_LSB:0] next_field,
    input logic [COND_MSB-COND_LSB:0] cond_field,
    input logic                       d_valid,
    input logic                       issue,
    input op_e                        op,
    input logic                       cond_true,
    input logic                       lc_zero_after,
    input logic [    STACK_PTR_W-1:0] stack_count,
    input logic                       running,
    input logic [        CAUSE_W-1:0] cause,
    input logic                       cmd_start,
    input logic                       cmd_step,
    input logic                       cmd_cont,
    input logic                       cmd_stop,
    // Wishbone slave port.
    input logic [               11:2] wb_adr_i,
    input logic [                3:0] wb_sel_i,
    input logic                       wb_cyc_i,
    input logic                       wb_stb_i,
    input logic                       wb_we_i,
    input logic                       wb_ack_o,
    input logic                       wb_err_o,
    input logic                       irq_o,
    // Keypad and display.
    input logic                       key_valid_o,
    input logic                       key_overrun,
    input logic                       key_avail,
    input logic                       key_take,
    input logic                       key_discard,
    input logic                       disp_we
);

  localparam logic [3:0] SEL_ALL = 4'b1111;
  localparam logic [STACK_PTR_W-1:0] STACK_EMPTY = '0;
  localparam logic [STACK_PTR_W-1:0] STACK_FULL = STACK_PTR_W'(STACK_DEPTH);
  // The reserved register-file words: inside the window, above R7's high word.
  localparam logic [11:0] ADDR_RF_RESERVED_FIRST = ADDR_RF_LAST + 12'h004;
  localparam logic [11:0] ADDR_RF_RESERVED_LAST = 12'h47C;

  // Fields of the D instruction, meaningful only while d_valid is set.
  next_e next_op;
  cond_e cond;
  logic  d_branch;  // issues with a next-address operation that reads COND

  assign next_op = next_e'(next_field);
  assign cond = cond_e'(cond_field);
  assign d_branch = issue && (next_op != NEXT_CONT);

  // Address classes of the strobe on the bus, as the host view defines them.
  logic [11:0] byte_addr;
  logic        strobe;
  logic        to_pstore;
  logic        to_rf;
  logic        to_rf_reserved;
  logic        to_csr;
  logic        to_unmapped;

  assign byte_addr = {wb_adr_i, 2'b00};
  assign strobe = wb_cyc_i && wb_stb_i;
  assign to_pstore = byte_addr <= ADDR_PSTORE_LAST;
  assign to_rf = (byte_addr >= ADDR_RF_FIRST) && (byte_addr <= ADDR_RF_LAST);
  assign to_rf_reserved = (byte_addr >= ADDR_RF_RESERVED_FIRST)
      && (byte_addr <= ADDR_RF_RESERVED_LAST);
  assign to_csr = byte_addr == ADDR_CSR;
  assign to_unmapped = !to_pstore && !to_rf && !to_rf_reserved && !to_csr;

  // ---------------------------------------------------------------------------------------
  // Every data operation issued.
  // ---------------------------------------------------------------------------------------

  c_op_nop :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_NOP);

  c_op_add :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_ADD);

  c_op_sub :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_SUB);

  c_op_cmp :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_CMP);

  c_op_addx :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_ADDX);

  c_op_subx :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_SUBX);

  c_op_nine :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_NINE);

  c_op_ten :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_TEN);

  c_op_mov :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_MOV);

  c_op_tst :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_TST);

  c_op_ldi :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_LDI);

  c_op_clr :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_CLR);

  c_op_shl0 :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_SHL0);

  c_op_shld :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_SHLD);

  c_op_shlx :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_SHLX);

  c_op_shli :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_SHLI);

  c_op_shr0 :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_SHR0);

  c_op_shrd :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_SHRD);

  c_op_shrx :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_SHRX);

  c_op_shri :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_SHRI);

  c_op_sld :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_SLD);

  c_op_srd :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_SRD);

  c_op_key :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_KEY);

  c_op_dsps :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_DSPS);

  c_op_dspd :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && op == OP_DSPD);

  // ---------------------------------------------------------------------------------------
  // Every next-address operation taken and not taken; the three ways of TW. A taken TRAP
  // never issues, so it is seen in D.
  // ---------------------------------------------------------------------------------------
  c_next_cont :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && next_op == NEXT_CONT);

  c_next_br_taken :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && next_op == NEXT_BR && cond_true);

  c_next_br_not_taken :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && next_op == NEXT_BR && !cond_true);

  c_next_call_taken :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && next_op == NEXT_CALL && cond_true);

  c_next_call_not_taken :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && next_op == NEXT_CALL && !cond_true);

  c_next_ret_taken :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && next_op == NEXT_RET && cond_true);

  c_next_ret_not_taken :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && next_op == NEXT_RET && !cond_true);

  c_next_halt_taken :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && next_op == NEXT_HALT && cond_true);

  c_next_halt_not_taken :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && next_op == NEXT_HALT && !cond_true);

  c_next_trap_taken :
  cover property (@(posedge clk_i) disable iff (rst_i)
      d_valid && next_op == NEXT_TRAP && cond_true && !issue);

  c_next_trap_not_taken :
  cover property (@(posedge clk_i) disable iff (rst_i) issue && next_op == NEXT_TRAP && !cond_true);

  c_next_tw_exit :
  cover property (@(posedge clk_i) disable iff (rst_i)
      issue && next_op == NEXT_TW && lc_zero_after);

  c_next_tw_repeat :
  cover property (@(posedge clk_i) disable iff (rst_i)
      issue && next_op == NEXT_TW && !lc_zero_after && cond_true);

  c_next_tw_target :
  cover property (@(posedge clk_i) disable iff (rst_i)
      issue && next_op == NEXT_TW && !lc_zero_after && !cond_true);

  // ---------------------------------------------------------------------------------------
  // Every condition true and false at an issued branch (ALWAYS cannot be false).
  // ---------------------------------------------------------------------------------------
  c_cond_always_true :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_ALWAYS);

  c_cond_c_true :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_C && cond_true);

  c_cond_c_false :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_C && !cond_true);

  c_cond_nc_true :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_NC && cond_true);

  c_cond_nc_false :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_NC && !cond_true);

  c_cond_z_true :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_Z && cond_true);

  c_cond_z_false :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_Z && !cond_true);

  c_cond_nz_true :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_NZ && cond_true);

  c_cond_nz_false :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_NZ && !cond_true);

  c_cond_n_true :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_N && cond_true);

  c_cond_n_false :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_N && !cond_true);

  c_cond_nn_true :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_NN && cond_true);

  c_cond_nn_false :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_NN && !cond_true);

  c_cond_lcz_true :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_LCZ && cond_true);

  c_cond_lcz_false :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_LCZ && !cond_true);

  c_cond_lcnz_true :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_LCNZ && cond_true);

  c_cond_lcnz_false :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_LCNZ && !cond_true);

  c_cond_dcz_true :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_DCZ && cond_true);

  c_cond_dcz_false :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_DCZ && !cond_true);

  c_cond_dcnz_true :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_DCNZ && cond_true);

  c_cond_dcnz_false :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_DCNZ && !cond_true);

  c_cond_key_true :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_KEY && cond_true);

  c_cond_key_false :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_KEY && !cond_true);

  c_cond_nkey_true :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_NKEY && cond_true);

  c_cond_nkey_false :
  cover property (@(posedge clk_i) disable iff (rst_i) d_branch && cond == COND_NKEY && !cond_true);

  // ---------------------------------------------------------------------------------------
  // Every halt cause, both stack faults, and the run commands. Causes are sticky, so a
  // cause is counted when its bit rises.
  // ---------------------------------------------------------------------------------------
  c_cause_done :
  cover property (@(posedge clk_i) disable iff (rst_i) $rose(cause[CAUSE_DONE]));

  c_cause_invalid :
  cover property (@(posedge clk_i) disable iff (rst_i) $rose(cause[CAUSE_INVALID]));

  c_cause_div_zero :
  cover property (@(posedge clk_i) disable iff (rst_i) $rose(cause[CAUSE_DIV_ZERO]));

  c_cause_bad_opcode :
  cover property (@(posedge clk_i) disable iff (rst_i) $rose(cause[CAUSE_BAD_OPCODE]));

  c_cause_stopped :
  cover property (@(posedge clk_i) disable iff (rst_i) $rose(cause[CAUSE_STOPPED]));

  c_stack_overflow :
  cover property (@(posedge clk_i) disable iff (rst_i)
      d_valid && next_op == NEXT_CALL && cond_true && stack_count == STACK_FULL);

  c_stack_underflow :
  cover property (@(posedge clk_i) disable iff (rst_i)
      d_valid && next_op == NEXT_RET && cond_true && stack_count == STACK_EMPTY);

  c_cmd_start :
  cover property (@(posedge clk_i) disable iff (rst_i) cmd_start);

  c_cmd_step :
  cover property (@(posedge clk_i) disable iff (rst_i) cmd_step);

  c_cmd_continue :
  cover property (@(posedge clk_i) disable iff (rst_i) cmd_cont);

  c_cmd_stop :
  cover property (@(posedge clk_i) disable iff (rst_i) cmd_stop);

  // Reset is the disabling condition elsewhere, so this one has none.
  c_reset_while_running :
  cover property (@(posedge clk_i) running && rst_i);

  c_irq :
  cover property (@(posedge clk_i) disable iff (rst_i) $rose(irq_o));

  // ---------------------------------------------------------------------------------------
  // Every Wishbone ERR case (the response follows the accepting clock), and block
  // transfers: a strobe held through a response and answered in the next clock but one.
  // ---------------------------------------------------------------------------------------
  c_err_unmapped :
  cover property (@(posedge clk_i) disable iff (rst_i) strobe && to_unmapped ##1 wb_err_o);

  c_err_rf_reserved :
  cover property (@(posedge clk_i) disable iff (rst_i) strobe && to_rf_reserved ##1 wb_err_o);

  c_err_pstore_write_running :
  cover property (@(posedge clk_i) disable iff (rst_i)
      strobe && to_pstore && wb_we_i && running ##1 wb_err_o);

  c_err_pstore_read_running :
  cover property (@(posedge clk_i) disable iff (rst_i)
      strobe && to_pstore && !wb_we_i && running ##1 wb_err_o);

  c_err_pstore_partial_write :
  cover property (@(posedge clk_i) disable iff (rst_i)
      strobe && to_pstore && wb_we_i && !running && wb_sel_i != SEL_ALL ##1 wb_err_o);

  c_err_rf_write_running :
  cover property (@(posedge clk_i) disable iff (rst_i)
      strobe && to_rf && wb_we_i && running ##1 wb_err_o);

  c_block_write :
  cover property (@(posedge clk_i) disable iff (rst_i)
      strobe && wb_we_i && wb_ack_o ##1 strobe && wb_we_i ##1 wb_ack_o);

  c_block_read :
  cover property (@(posedge clk_i) disable iff (rst_i)
      strobe && !wb_we_i && wb_ack_o ##1 strobe && !wb_we_i && (to_rf || to_csr) ##1 wb_ack_o);

  c_block_pstore_read :
  cover property (@(posedge clk_i) disable iff (rst_i)
      strobe && !wb_we_i && wb_ack_o ##1 strobe && !wb_we_i && to_pstore ##2 wb_ack_o);

  // ---------------------------------------------------------------------------------------
  // Keypad and display.
  // ---------------------------------------------------------------------------------------
  c_key_accepted :
  cover property (@(posedge clk_i) disable iff (rst_i) key_valid_o);

  c_key_overrun :
  cover property (@(posedge clk_i) disable iff (rst_i) $rose(key_overrun));

  c_key_taken :
  cover property (@(posedge clk_i) disable iff (rst_i) key_take && key_avail);

  // START's discard: an unread key dropped, a key accepted at the edge before START's
  // accepting edge (dropped with it) and one accepted at that edge itself (kept).
  c_key_discarded :
  cover property (@(posedge clk_i) disable iff (rst_i) key_discard && key_avail);

  c_key_accepted_before_start :
  cover property (@(posedge clk_i) disable iff (rst_i) key_discard && key_valid_o);

  c_key_accepted_at_start :
  cover property (@(posedge clk_i) disable iff (rst_i) key_discard ##1 key_valid_o);

  c_display_write :
  cover property (@(posedge clk_i) disable iff (rst_i) disp_we);

endmodule
