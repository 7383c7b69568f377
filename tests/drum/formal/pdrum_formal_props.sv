// pdrum_formal_props: proof obligations of pundit_drum, bound into its top with tp_i, rp_i and
// the Wishbone inputs free under the family's classic-master assumption: the MAX_SIMUL cap,
// exact strike delay and on-time, no hammer outside PRINT, outputs off after a stop, a stall,
// a SYNC cut-off or a reset, the bank roles, and the tracker's and the line buffer's strobes.
module pdrum_formal_props
  import pdrum_pkg::*;
#(
    parameter int COLUMNS = COLUMNS_DEFAULT
) (
    input logic                                        clk_i,
    input logic                                        rst_i,
    input logic         [           11:2]              wb_adr_i,
    input logic         [            3:0]              wb_sel_i,
    input logic                                        wb_cyc_i,
    input logic                                        wb_stb_i,
    input logic                                        wb_we_i,
    input logic         [     HOST_W-1:0]              wb_dat_i,
    input logic                                        wb_ack_o,
    input logic                                        wb_err_o,
    input logic         [    COLUMNS-1:0]              hammer_o,
    input logic                                        color_o,
    input logic                                        feed_o,
    input logic                                        motor_o,
    // Register requests as the front end passes them, and RUNNING.
    input logic                                        req,
    input logic         [           11:2]              adr,
    input logic                                        we,
    input logic         [     HOST_W-1:0]              wdata,
    input logic                                        refuse,
    input logic                                        run,
    input logic         [MAX_SIMUL_W-1:0]              max_simul,
    input logic         [    DELAY_W-1:0]              delay,
    input logic         [  ON_TIME_W-1:0]              on_time,
    input logic                                        tp_rise,
    input logic                                        tp_event,
    input logic                                        rev_start,
    input logic                                        sync_err,
    input logic                                        stall,
    input seq_state_e                                  state,
    input logic                                        line_start,
    input logic                                        line_abort,
    input logic                                        line_done,
    input logic                                        arm,
    input logic                                        flush,
    input logic                                        queue_we,
    input bank_state_e  [  NUM_BANKS-1:0]              bank_state,
    input logic         [ BANK_IDX_W-1:0]              next_bank,
    // The scheduler's timer starts and busy flags.
    input logic         [    COLUMNS-1:0]              start,
    input logic         [    COLUMNS-1:0]              busy,
    // For the invariants the timing proofs rest on: the pick flop, the columns still to
    // print, and each pulse timer's state and count.
    input logic                                        pick,
    input logic         [    COLUMNS-1:0]              todo,
    input pulse_state_e [    COLUMNS-1:0]              timer_state,
    input logic         [    COLUMNS-1:0][DELAY_W-1:0] timer_count,
    // For the invariants done_once rests on: the line buffer's printing-bank register.
    input logic         [ BANK_IDX_W-1:0]              print_bank
);

  localparam int WORD_ADDR_W = ADDR_W - WORD_LSB;
  localparam logic [WORD_ADDR_W-1:0] WORD_COMMAND = ADDR_COMMAND[ADDR_W-1:WORD_LSB];
  localparam logic [DELAY_W-1:0] DELAY_LOW = DELAY_W'(DELAY_MIN);
  localparam logic [1:0] PULSE_UNUSED = 2'd3;

  // The solver starts every register at any value except this one, so the first clock is
  // in reset and the proof covers every state reachable from reset. The initial value is
  // the formal start state, which a reset cannot give.
  /* verilator lint_off PROCASSINIT */
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic rst_q;
  logic request_waiting_q;
  logic [11:2] held_adr_q;
  logic [3:0] held_sel_q;
  logic held_we_q;
  logic [HOST_W-1:0] held_dat_q;
  logic [COLUMNS-1:0] hammer_q;
  logic abort_q;
  logic stall_q;
  logic stop_ack_q;  // the ACK clock of a STOP found RUNNING 1
  logic stop_after_q;  // the clock after that ACK
  logic sync_print_q;  // sync_err in PRINT in the clock before
  logic arm_q;
  logic flush_q;
  logic done_q;
  logic [BANK_IDX_W-1:0] next_bank_q;
  bank_state_e [NUM_BANKS-1:0] bank_state_q;
  logic stop_accepted;

  logic [COLUMNS-1:0] rise;
  logic [COLUMNS-1:0] wait_armed_q;
  logic [COLUMNS-1:0][DELAY_W-1:0] wait_q;
  logic [COLUMNS-1:0][ON_TIME_W-1:0] on_left;
  logic [COLUMNS-1:0][ON_TIME_W-1:0] on_left_q;
  logic [COLUMNS-1:0] started_q;
  logic tp_event_q;
  logic tp_rise_q;
  logic tp_rise_q2;
  logic [NUM_BANKS-1:0] done_since_arm_q;

  pdrum_formal_twins_history #(
      .COLUMNS(COLUMNS)
  ) u_history (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .hammer_o        (hammer_o),
      .start           (start),
      .tp_rise         (tp_rise),
      .tp_event        (tp_event),
      .line_abort      (line_abort),
      .line_start      (line_start),
      .line_done       (line_done),
      .arm             (arm),
      .delay           (delay),
      .on_time         (on_time),
      .bank_state      (bank_state),
      .next_bank       (next_bank),
      .rise            (rise),
      .tp_event_q      (tp_event_q),
      .tp_rise_q       (tp_rise_q),
      .tp_rise_q2      (tp_rise_q2),
      .wait_armed_q    (wait_armed_q),
      .wait_q          (wait_q),
      .on_left         (on_left),
      .on_left_q       (on_left_q),
      .started_q       (started_q),
      .done_since_arm_q(done_since_arm_q)
  );

  assign stop_accepted = req & we & ~refuse & (adr == WORD_COMMAND) & wdata[COMMAND_STOP] & run;

  always_ff @(posedge clk_i) begin
    past_valid_q      <= 1'b1;
    rst_q             <= rst_i;
    request_waiting_q <= wb_cyc_i & wb_stb_i & ~wb_ack_o & ~wb_err_o;
    held_adr_q        <= wb_adr_i;
    held_sel_q        <= wb_sel_i;
    held_we_q         <= wb_we_i;
    held_dat_q        <= wb_dat_i;
    hammer_q          <= hammer_o;
    abort_q           <= line_abort;
    stall_q           <= stall;
    stop_ack_q        <= stop_accepted;
    stop_after_q      <= stop_ack_q;
    sync_print_q      <= sync_err & (state == SEQ_PRINT);
    arm_q             <= arm;
    flush_q           <= flush;
    done_q            <= line_done;
    next_bank_q       <= next_bank;
    bank_state_q      <= bank_state;
  end

  // Per-column and per-bank terms, each 1 where its property holds.
  logic [    COLUMNS-1:0] ok_on_time_max;
  logic [    COLUMNS-1:0] ok_on_time_exact;
  logic [    COLUMNS-1:0] ok_delay_exact;
  logic [    COLUMNS-1:0] ok_strike_once;
  logic [  NUM_BANKS-1:0] ok_queue_kept;
  logic [  NUM_BANKS-1:0] ok_printing_kept;
  logic [  NUM_BANKS-1:0] ok_done_once;
  logic [MAX_SIMUL_W-1:0] busy_count;
  logic                   outputs_off;
  logic [    COLUMNS-1:0] inv_hammer_on;
  logic [    COLUMNS-1:0] inv_state_used;
  logic [    COLUMNS-1:0] inv_busy_done;
  logic [    COLUMNS-1:0] inv_busy_print;
  logic [    COLUMNS-1:0] inv_on_count;
  logic [    COLUMNS-1:0] inv_on_left;
  logic [    COLUMNS-1:0] inv_wait;
  logic [  NUM_BANKS-1:0] inv_print_bank;
  logic [  NUM_BANKS-1:0] inv_done_not_printing;

  always_comb begin
    busy_count = '0;
    for (int col = 0; col < COLUMNS; col++) begin
      busy_count = busy_count + MAX_SIMUL_W'(busy[col]);
      // Still on after the clock in which ON_TIME ran out.
      ok_on_time_max[col] = !(hammer_o[col] && !rise[col] && on_left_q[col] == '1);
      // Off again, not by a line abort or a reset: ON_TIME ran out in the clock before.
      ok_on_time_exact[col] = !(hammer_q[col] && !hammer_o[col] && !abort_q && !rst_q)
          || on_left_q[col] == '1;
      ok_delay_exact[col] = !rise[col] || (wait_armed_q[col] && wait_q[col] == '1);
      ok_strike_once[col] = !(start[col] && started_q[col]);
      // The timer: its hammer flop is its ON state, a busy timer is a started column in
      // PRINT, and an on count never wraps.
      inv_hammer_on[col] = hammer_o[col] == (timer_state[col] == PULSE_ON);
      inv_state_used[col] = timer_state[col] != PULSE_UNUSED;
      inv_busy_done[col] = !(busy[col] && todo[col]);
      inv_busy_print[col] = !busy[col] || state == SEQ_PRINT;
      inv_on_count[col] = timer_state[col] != PULSE_ON || timer_count[col] != '1;
      // The history counters follow the timer's count.
      inv_on_left[col] = timer_state[col] != PULSE_ON || on_left[col] == timer_count[col];
      inv_wait[col] = timer_state[col] != PULSE_DELAY
          || (wait_armed_q[col] && wait_q[col] == timer_count[col]);
    end
    for (int bank_idx = 0; bank_idx < NUM_BANKS; bank_idx++) begin
      ok_queue_kept[bank_idx] = rst_q || bank_state_q[bank_idx] != BANK_QUEUED
          || bank_state[bank_idx] == BANK_QUEUED
          || (bank_state[bank_idx] == BANK_PRINTING && arm_q
              && next_bank_q == BANK_IDX_W'(bank_idx))
          || (bank_state[bank_idx] == BANK_FREE && flush_q);
      ok_printing_kept[bank_idx] = rst_q || bank_state_q[bank_idx] != BANK_PRINTING
          || bank_state[bank_idx] == BANK_PRINTING
          || (bank_state[bank_idx] == BANK_FREE && (done_q || flush_q));
      ok_done_once[bank_idx] = !(line_done && bank_state[bank_idx] == BANK_PRINTING
          && done_since_arm_q[bank_idx]);
      // A PRINTING bank is the printing-bank register's, in ARMED or PRINT only; a bank whose
      // line has ended since its arm is no longer PRINTING.
      inv_print_bank[bank_idx] = bank_state[bank_idx] != BANK_PRINTING
          || (print_bank == BANK_IDX_W'(bank_idx) && (state == SEQ_ARMED || state == SEQ_PRINT));
      inv_done_not_printing[bank_idx] = !(done_since_arm_q[bank_idx]
          && bank_state[bank_idx] == BANK_PRINTING);
    end
  end

  assign outputs_off = hammer_o == '0 && !color_o && !feed_o && !motor_o;

  always_comb begin
    if (!past_valid_q) begin
      m_reset_first : assume (rst_i);
    end
    if (past_valid_q && !rst_i) begin
      // Classic master: with CYC high a strobe and its request stay unchanged until the
      // response; the master may drop CYC at any clock. The data is held only for a write.
      m_classic_hold :
      assume (!request_waiting_q || !wb_cyc_i || (wb_stb_i && wb_adr_i == held_adr_q
          && wb_sel_i == held_sel_q && wb_we_i == held_we_q
          && (!wb_we_i || wb_dat_i == held_dat_q)));

      p_busy_le_max_simul : assert (busy_count <= max_simul);
      p_on_time_max : assert (ok_on_time_max == '1);
      p_on_time_exact : assert (ok_on_time_exact == '1);
      p_delay_exact : assert (ok_delay_exact == '1);
      p_no_hammer_outside_print : assert (hammer_o == '0 || (state == SEQ_PRINT && motor_o));
      p_outputs_off_after_stop : assert (!(stall_q || stop_after_q || rst_q) || outputs_off);
      p_sync_cuts_hammers : assert (!sync_print_q || hammer_o == '0);
      p_no_done_on_sync : assert (!(line_done && sync_err));
      p_queue_kept : assert (ok_queue_kept == '1);
      p_printing_kept : assert (ok_printing_kept == '1);
      p_done_once : assert (ok_done_once == '1);
      p_strike_once : assert (ok_strike_once == '1);
      p_no_queue_at_flush : assert (!(queue_we && flush));
      p_events_exclusive : assert (!(sync_err && (tp_event || rev_start)));
    end
    // Invariants of every state after the first clock, reset clocks included: the timing
    // tasks prove h_*, and done_once proves hb_*, in the same run as their property, which
    // makes the induction short.
    if (past_valid_q) begin
      h_hammer_on : assert (inv_hammer_on == '1);
      h_state_used : assert (inv_state_used == '1);
      h_busy_done : assert (inv_busy_done == '1);
      h_busy_print : assert (inv_busy_print == '1);
      h_on_count : assert (inv_on_count == '1);
      h_on_left : assert (inv_on_left == '1);
      h_wait : assert (inv_wait == '1);
      h_on_time : assert (on_time != '0);
      h_delay : assert (delay >= DELAY_LOW);
      h_pick_event : assert (!pick || tp_event_q);
      h_pick_edge : assert (!pick || tp_rise_q2);
      h_event_edge : assert (!tp_event || tp_rise_q);
      hb_print_bank : assert (inv_print_bank == '1);
      hb_done_not_printing : assert (inv_done_not_printing == '1);
    end
  end

endmodule

bind pundit_drum pdrum_formal_props #(
    .COLUMNS(COLUMNS)
) u_formal_props (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .wb_adr_i(wb_adr_i),
    .wb_sel_i(wb_sel_i),
    .wb_cyc_i(wb_cyc_i),
    .wb_stb_i(wb_stb_i),
    .wb_we_i(wb_we_i),
    .wb_dat_i(wb_dat_i),
    .wb_ack_o(wb_ack_o),
    .wb_err_o(wb_err_o),
    .hammer_o(hammer_o),
    .color_o(color_o),
    .feed_o(feed_o),
    .motor_o(motor_o),
    .req(reg_bus.req),
    .adr(reg_bus.adr),
    .we(reg_bus.we),
    .wdata(reg_bus.wdata),
    .refuse(reg_bus.refuse),
    .run(cfg_bus.run),
    .max_simul(cfg_bus.max_simul),
    .delay(cfg_bus.delay),
    .on_time(cfg_bus.on_time),
    .tp_rise(tp_bus.rise),
    .tp_event(track_bus.tp_event),
    .rev_start(track_bus.rev_start),
    .sync_err(track_bus.sync_err),
    .stall(track_bus.stall),
    .state(seq_bus.state),
    .line_start(seq_bus.line_start),
    .line_abort(seq_bus.line_abort),
    .line_done(seq_bus.line_done),
    .arm(line_bus.arm),
    .flush(line_bus.flush),
    .queue_we(bank_bus.queue_we),
    .bank_state(bank_bus.state),
    .next_bank(bank_bus.next_bank),
    .start(u_sched.sel),
    .busy(u_sched.busy),
    // The harness runs at COLUMNS 4: one timer name per column.
    .pick(u_sched.pick_q),
    .todo(u_sched.todo_q),
    .timer_state({
      u_sched.g_timer[3].u_timer.state_q,
      u_sched.g_timer[2].u_timer.state_q,
      u_sched.g_timer[1].u_timer.state_q,
      u_sched.g_timer[0].u_timer.state_q
    }),
    .timer_count({
      u_sched.g_timer[3].u_timer.count_q,
      u_sched.g_timer[2].u_timer.count_q,
      u_sched.g_timer[1].u_timer.count_q,
      u_sched.g_timer[0].u_timer.count_q
    }),
    .print_bank(u_lbuf.print_q)
);
