// pdrum_cover_points: the cover points of the drum chapter's test plan, one labelled cover
// property per row, bound into pundit_drum in test builds. Shadows of the scheduler's columns
// to print and pulse timers, and of the tracker's gap counter, classify the faults; the reset
// pulse's own filtered edge, not rev_start, marks a reset pulse (one that synchronizes has none).
module pdrum_cover_points #(
    parameter int COLUMNS = pdrum_pkg::COLUMNS_DEFAULT
) (
    input logic                                 clk_i,
    input logic                                 rst_i,
    input logic                   [COLUMNS-1:0] hammer_o,
    input logic                                 irq_o,
          pcom_reg_if.monitor                   host,
          pdrum_cfg_if.monitor                  cfg,
          pdrum_bank_if.monitor                 bank,
          pdrum_line_if.monitor                 line,
          pdrum_sensor_if.monitor               tp_sensor,
          pdrum_sensor_if.monitor               rp_sensor,
          pdrum_track_if.monitor                track,
          pdrum_seq_if.monitor                  seq
);
  import pdrum_pkg::*;

  localparam int GAP_W = 32;
  localparam int AGE_W = 22;
  localparam int COUNT_W = 6;

  // ---------------------------------------------------------------------------------------
  // Host request classes, as the register map and the refusal list define them.
  // ---------------------------------------------------------------------------------------
  logic [ADDR_W-1:0] addr;
  logic              to_command;
  logic              to_setting;
  logic              to_entry;
  logic              to_attr;
  logic              mapped;
  logic              target_bank;
  logic              cmd_start;
  logic              cmd_stop;
  logic              cmd_queue;
  logic              cmd_bank;
  logic              stopping;
  logic              queue_req;
  logic              stop_accept;
  logic              start_accept;
  logic              start_loose;
  logic              cause_write;
  logic              out_of_range;

  assign addr = {host.adr, 2'b00};
  assign to_command = addr == ADDR_COMMAND;
  assign to_setting = (addr >= ADDR_POSITIONS && addr <= ADDR_IDLE_TIME)
      || addr == ADDR_MIN_INTERVAL || addr == ADDR_MAX_INTERVAL;
  assign to_entry = addr >= ADDR_BANK0_FIRST
      && (addr - ADDR_BANK0_FIRST) % 12'h080 < ADDR_W'(4 * COLUMNS)
      && addr < ADDR_BANK1_FIRST + 12'h080;
  assign to_attr = addr == ADDR_ATTR_FIRST || addr == ADDR_ATTR_FIRST + 12'h004;
  assign mapped = addr <= ADDR_MAX_INTERVAL || to_attr || to_entry;
  assign target_bank = to_attr ? addr[2] : addr >= ADDR_BANK1_FIRST;
  assign cmd_start = host.wdata[0];
  assign cmd_stop = host.wdata[1];
  assign cmd_queue = host.wdata[2];
  assign cmd_bank = host.wdata[8];
  assign stopping = track.stall || (!cfg.run && seq.state != SEQ_STOPPED);
  assign queue_req = host.req && host.we && to_command && cmd_queue;
  assign stop_accept = host.req && !host.refuse && host.we && to_command && cmd_stop && cfg.run;
  assign start_accept = host.req && !host.refuse && host.we && to_command && cmd_start;
  // A START that only the interval pair refuses: MAX_INTERVAL >= 2 * MIN_INTERVAL.
  assign start_loose = host.req && host.refuse && host.we && to_command && cmd_start && !cmd_stop
      && {1'b0, cfg.max_interval} >= {cfg.min_interval, 1'b0};
  assign cause_write = host.req && !host.refuse && host.we && addr == ADDR_IRQ_CAUSE;

  always_comb begin
    out_of_range = 1'b0;
    unique case (addr)
      ADDR_POSITIONS: out_of_range = host.wdata[4:0] == '0 || host.wdata[4:0] > 5'(POSITIONS_MAX);
      ADDR_MAX_SIMUL: out_of_range = host.wdata[4:0] == '0;
      ADDR_FILTER: out_of_range = host.wdata[15:0] == '0 || host.wdata[31:16] == '0;
      ADDR_DELAY: out_of_range = host.wdata[19:0] < 20'd3;
      ADDR_ON_TIME: out_of_range = host.wdata[19:0] == '0;
      ADDR_FEED_TIME, ADDR_SPINUP_TIME, ADDR_STALL_TIME, ADDR_MIN_INTERVAL, ADDR_MAX_INTERVAL:
      out_of_range = host.wdata[27:0] == '0;
      ADDR_IDLE_TIME: out_of_range = host.wdata == '0;
      default: out_of_range = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Tracker shadow: the gap counter and the seen flag, and the kinds each clock matches.
  // ---------------------------------------------------------------------------------------
  logic             tp;
  logic             rp;
  logic [GAP_W-1:0] gap;
  logic [GAP_W-1:0] gap_next;  // clocks since the last tp, counting this one
  logic             seen;
  logic             checking;
  logic             count_match;
  logic             extra_match;
  logic             short_match;
  logic             long_match;
  logic [      2:0] kinds_matched;

  assign tp = tp_sensor.rise;
  assign rp = rp_sensor.rise;
  assign gap_next = gap + 1'b1;
  assign checking = track.synced && track.at_speed && seen;
  assign count_match = rp && track.synced && track.tp_count != cfg.positions;
  assign extra_match = tp && !rp && track.tp_count == cfg.positions;
  assign short_match = checking && tp && gap_next < GAP_W'(cfg.min_interval);
  assign long_match = checking && !tp && !track.stall && gap_next >= GAP_W'(cfg.max_interval);
  assign kinds_matched = 3'(count_match) + 3'(extra_match) + 3'(short_match) + 3'(long_match);

  always_ff @(posedge clk_i) begin
    if (rst_i || !track.motor_on) begin
      gap  <= '0;
      seen <= 1'b0;
    end else begin
      gap  <= tp ? '0 : gap_next;
      seen <= seen || tp;
    end
  end

  logic fault_count;
  logic fault_extra;
  logic fault_short;
  logic fault_long;

  assign fault_count = track.sync_err && track.sync_kind == SYNC_FAULT_COUNT;
  assign fault_extra = track.sync_err && track.sync_kind == SYNC_FAULT_EXTRA;
  assign fault_short = track.sync_err && track.sync_kind == SYNC_FAULT_SHORT;
  assign fault_long  = track.sync_err && track.sync_kind == SYNC_FAULT_LONG;

  // ---------------------------------------------------------------------------------------
  // Scheduler shadow: columns to print, pulse timers, the pick, as the chapter's cycle model.
  // ---------------------------------------------------------------------------------------
  logic                                 in_print;
  logic                                 pick_q;
  logic        [  POS_W-1:0]            pick_pos_q;
  logic        [COLUMNS-1:0]            todo;
  logic        [COLUMNS-1:0]            busy;
  logic        [COLUMNS-1:0]            in_delay;
  logic        [COLUMNS-1:0]            match;
  logic        [COLUMNS-1:0]            sel;
  logic        [COLUMNS-1:0]            waited;
  logic        [COLUMNS-1:0][AGE_W-1:0] age;
  logic                                 picking;
  logic                                 struck;
  logic signed [COUNT_W+1:0]            room;
  logic        [COUNT_W-1:0]            match_count;
  logic        [COUNT_W-1:0]            busy_count;
  logic        [  AGE_W-1:0]            last_busy_age;

  assign in_print = seq.state == SEQ_PRINT;
  assign picking = pick_q && in_print && !seq.line_abort;
  assign last_busy_age = AGE_W'(cfg.delay) + AGE_W'(cfg.on_time) - AGE_W'(4);

  always_comb begin
    match = '0;
    in_delay = '0;
    match_count = '0;
    busy_count = '0;
    for (int col = 0; col < COLUMNS; col++) begin
      match[col] = todo[col] && line.entries[col].pos == pick_pos_q;
      in_delay[col] = busy[col] && age[col] + AGE_W'(3) < AGE_W'(cfg.delay);
      match_count = match_count + COUNT_W'(match[col]);
      busy_count = busy_count + COUNT_W'(busy[col]);
    end
    room = $signed({2'b00, COUNT_W'(cfg.max_simul)}) - $signed({2'b00, busy_count});
    sel  = '0;
    begin
      logic signed [COUNT_W+1:0] left;
      left = room;
      for (int col = 0; col < COLUMNS; col++) begin
        if (picking && match[col] && left > 0) begin
          sel[col] = 1'b1;
          left = left - 1'sb1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pick_q     <= 1'b0;
      pick_pos_q <= '0;
      todo       <= '0;
      busy       <= '0;
      age        <= '0;
      struck     <= 1'b0;
      waited     <= '0;
    end else begin
      pick_q     <= track.tp_event;
      pick_pos_q <= track.tp_pos;
      if (seq.line_abort) begin
        todo <= '0;
        busy <= '0;
      end else if (seq.line_start) begin
        for (int col = 0; col < COLUMNS; col++) todo[col] <= line.entries[col].print;
      end else begin
        todo <= todo & ~sel;
      end
      for (int col = 0; col < COLUMNS; col++) begin
        if (seq.line_abort) begin
          age[col] <= '0;
        end else if (sel[col]) begin
          busy[col] <= 1'b1;
          age[col]  <= '0;
        end else if (busy[col]) begin
          age[col] <= age[col] + 1'b1;
          if (age[col] + 1'b1 > last_busy_age) busy[col] <= 1'b0;
        end
      end
      if (seq.line_start || seq.line_abort) begin
        struck <= 1'b0;
      end else if (sel != '0) begin
        struck <= 1'b1;
      end
      if (seq.line_start || seq.line_abort) begin
        waited <= '0;
      end else if (track.rev_start && in_print) begin
        waited <= todo;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // History of lines, queues and causes.
  // ---------------------------------------------------------------------------------------
  seq_state_e       state_q;
  logic             synced_q;
  logic             checking_q;
  logic             long_in_gap;
  logic             restrike;
  logic             blank;
  logic       [1:0] revs_since_done;
  logic             from_feed;
  logic             queue_q;
  logic             queue_q2;
  logic             stop_q;
  logic             stop_q2;
  logic             stall_q;
  logic             stall_q2;
  logic             done_q;
  logic             done_q2;
  logic             sync_q;
  logic             sync_q2;
  logic             irq_q;
  logic             rp_q;
  logic             window_hold;
  logic             hold_q;
  logic             fresh_sync;
  logic             seen_q;
  logic             at_speed_q;
  logic             closed_q;
  logic             began_checked;

  assign from_feed   = seq.state == SEQ_READY && state_q == SEQ_FEED;
  // PRINT with the scheduler idle, the line held only by short_window.
  assign window_hold = seq.state == SEQ_PRINT && seq.idle && track.short_window && !track.sync_err;

  always_ff @(posedge clk_i) begin
    state_q    <= seq_state_e'(seq.state);
    synced_q   <= track.synced;
    checking_q <= checking;
    queue_q    <= bank.queue_we;
    queue_q2   <= queue_q;
    stop_q     <= stop_accept;
    stop_q2    <= stop_q;
    stall_q    <= track.stall;
    stall_q2   <= stall_q;
    done_q     <= seq.line_done;
    done_q2    <= done_q;
    sync_q     <= track.sync_err;
    sync_q2    <= sync_q;
    irq_q      <= irq_o;
    rp_q       <= rp;
    hold_q     <= window_hold;
    seen_q     <= seen;
    at_speed_q <= track.at_speed;
    closed_q   <= track.synced && track.tp_count == cfg.positions;
    if (rst_i) begin
      long_in_gap     <= 1'b0;
      restrike        <= 1'b0;
      blank           <= 1'b0;
      revs_since_done <= '0;
    end else begin
      if (!track.motor_on || tp) begin
        long_in_gap <= 1'b0;
      end else if (fault_long) begin
        long_in_gap <= 1'b1;
      end
      if (track.sync_err && in_print) begin
        restrike <= 1'b1;
      end else if (seq.line_done || line.flush) begin
        restrike <= 1'b0;
      end
      if (seq.line_start) begin
        blank <= 1'b1;
        for (int col = 0; col < COLUMNS; col++) if (line.entries[col].print) blank <= 1'b0;
      end
      if (seq.line_done) begin
        revs_since_done <= '0;
      end else if (track.rev_start && revs_since_done != 2'd3) begin
        revs_since_done <= revs_since_done + 1'b1;
      end
    end
    // The revolution begun at the last reset pulse the tracker took: at speed, pulse seen.
    if (rst_i || !track.motor_on) begin
      began_checked <= 1'b0;
    end else if (rp_q && track.synced) begin
      began_checked <= at_speed_q && seen_q;
    end
    // Synchronized by the last reset pulse, with no rev_start since.
    if (rst_i || !track.synced) begin
      fresh_sync <= 1'b0;
    end else if (!synced_q) begin
      fresh_sync <= 1'b1;
    end else if (track.rev_start) begin
      fresh_sync <= 1'b0;
    end
  end

  // revs_since_done counts the reset pulses after the last LINE_DONE, this clock's included.
  logic [1:0] revs_now;
  assign revs_now = revs_since_done + 2'(track.rev_start);

  // Sequencer states, stops, stalls and resets.

  c_state_stopped :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_STOPPED && state_q != SEQ_STOPPED);

  c_state_idle :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_IDLE && state_q != SEQ_IDLE);

  c_state_spinup :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_SPINUP && state_q != SEQ_SPINUP);

  c_state_ready :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_READY && state_q != SEQ_READY);

  c_state_armed :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_ARMED && state_q != SEQ_ARMED);

  c_state_print :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_PRINT && state_q != SEQ_PRINT);

  c_state_feed :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_FEED && state_q != SEQ_FEED);

  c_stop_in_idle :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_IDLE && !cfg.run && !track.stall);

  c_stop_in_spinup :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_SPINUP && !cfg.run && !track.stall);

  c_stop_in_ready :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_READY && !cfg.run && !track.stall);

  c_stop_in_armed :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_ARMED && !cfg.run && !track.stall);

  c_stop_in_print :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_PRINT && !cfg.run && !track.stall);

  c_stop_in_feed :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_FEED && !cfg.run && !track.stall);

  c_stall_in_spinup :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_SPINUP && track.stall);

  c_stall_in_ready :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_READY && track.stall);

  c_stall_in_armed :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_ARMED && track.stall);

  c_stall_in_print :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_PRINT && track.stall);

  c_stall_in_feed :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.state == SEQ_FEED && track.stall);

  c_reset_in_stopped :
  cover property (@(posedge clk_i) rst_i && seq.state == SEQ_STOPPED);

  c_reset_in_idle :
  cover property (@(posedge clk_i) rst_i && seq.state == SEQ_IDLE);

  c_reset_in_spinup :
  cover property (@(posedge clk_i) rst_i && seq.state == SEQ_SPINUP);

  c_reset_in_ready :
  cover property (@(posedge clk_i) rst_i && seq.state == SEQ_READY);

  c_reset_in_armed :
  cover property (@(posedge clk_i) rst_i && seq.state == SEQ_ARMED);

  c_reset_in_print :
  cover property (@(posedge clk_i) rst_i && seq.state == SEQ_PRINT);

  c_reset_in_feed :
  cover property (@(posedge clk_i) rst_i && seq.state == SEQ_FEED);

  // SYNC faults by kind and state (the clock F+1 with sync_err).

  c_sync_count_in_spinup :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_count && seq.state == SEQ_SPINUP);

  c_sync_count_in_ready :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_count && seq.state == SEQ_READY);

  c_sync_count_in_armed :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_count && seq.state == SEQ_ARMED);

  c_sync_count_in_print :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_count && seq.state == SEQ_PRINT);

  c_sync_count_in_feed :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_count && seq.state == SEQ_FEED);

  c_sync_extra_in_spinup :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_extra && seq.state == SEQ_SPINUP);

  c_sync_extra_in_ready :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_extra && seq.state == SEQ_READY);

  c_sync_extra_in_armed :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_extra && seq.state == SEQ_ARMED);

  c_sync_extra_in_print :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_extra && seq.state == SEQ_PRINT);

  c_sync_extra_in_feed :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_extra && seq.state == SEQ_FEED);

  c_sync_short_in_ready :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_short && seq.state == SEQ_READY);

  c_sync_short_in_armed :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_short && seq.state == SEQ_ARMED);

  c_sync_short_in_print :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_short && seq.state == SEQ_PRINT);

  c_sync_short_in_feed :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_short && seq.state == SEQ_FEED);

  c_sync_long_in_ready :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_long && seq.state == SEQ_READY);

  c_sync_long_in_armed :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_long && seq.state == SEQ_ARMED);

  c_sync_long_in_print :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_long && seq.state == SEQ_PRINT);

  c_sync_long_in_feed :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_long && seq.state == SEQ_FEED);

  // Where in a line a fault in PRINT falls.

  c_sync_short_start :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_short && in_print && todo != '0 && !struck);

  c_sync_long_start :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_long && in_print && todo != '0 && !struck);

  c_sync_count_middle :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_count && in_print && todo != '0 && struck);

  c_sync_extra_middle :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_extra && in_print && todo != '0 && struck);

  c_sync_short_middle :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_short && in_print && todo != '0 && struck);

  c_sync_long_middle :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_long && in_print && todo != '0 && struck);

  c_sync_count_end :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_count && in_print && todo == '0 && busy != '0);

  c_sync_extra_end :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_extra && in_print && todo == '0 && busy != '0);

  c_sync_short_end :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_short && in_print && todo == '0 && busy != '0);

  c_sync_long_end :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_long && in_print && todo == '0 && busy != '0);

  c_sync_cut_on :
  cover property (@(posedge clk_i) disable iff (rst_i) track.sync_err && in_print && hammer_o != '0);

  c_sync_cut_delay :
  cover property (@(posedge clk_i) disable iff (rst_i) track.sync_err && in_print && in_delay != '0);

  c_sync_at_idle :
  cover property (@(posedge clk_i) disable iff (rst_i) track.sync_err && in_print && seq.idle);

  c_sync_two_kinds :
  cover property (@(posedge clk_i) disable iff (rst_i) track.motor_on && kinds_matched >= 2);

  c_sync_unsynced_extra :
  cover property (@(posedge clk_i) disable iff (rst_i) fault_extra && !synced_q);

  c_long_first_check :
  cover property (@(posedge clk_i) disable iff (rst_i) track.motor_on && long_match && checking && !checking_q);

  c_long_then_stall :
  cover property (@(posedge clk_i) disable iff (rst_i) track.stall && long_in_gap);

  c_long_at_stall :
  cover property (@(posedge clk_i) disable iff (rst_i) track.stall && checking && gap_next >= GAP_W'(cfg.max_interval));

  c_interval_min :
  cover property (@(posedge clk_i) disable iff (rst_i) track.motor_on && tp && checking && cfg.min_interval > INTERVAL_W'(2) && gap_next == GAP_W'(cfg.min_interval) && kinds_matched == 0);

  c_interval_max :
  cover property (@(posedge clk_i) disable iff (rst_i) track.motor_on && tp && checking && gap_next == GAP_W'(cfg.max_interval) && kinds_matched == 0);

  c_restrike_done :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.line_done && restrike);

  c_restrike_twice :
  cover property (@(posedge clk_i) disable iff (rst_i) track.sync_err && in_print && restrike);

  // The pick and the cap.

  c_cap_reached :
  cover property (@(posedge clk_i) disable iff (rst_i) picking && room > 0 && $signed(
      {2'b00, match_count}
  ) > room);

  c_cap_busy_full :
  cover property (@(posedge clk_i) disable iff (rst_i) picking && match != '0 && room <= 0);

  c_column_waits_rev :
  cover property (@(posedge clk_i) disable iff (rst_i) picking && (sel & waited) != '0);

  c_line_revs_max :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.line_revs == LINE_REVS_MAX);

  // Lines, colour and feed.

  c_line_red :
  cover property (@(posedge clk_i) disable iff (rst_i) line.arm && line.next_red);

  c_line_black :
  cover property (@(posedge clk_i) disable iff (rst_i) line.arm && !line.next_red);

  c_red_after_black :
  cover property (@(posedge clk_i) disable iff (rst_i) line.arm && line.next_red && !line.print_red && from_feed);

  c_blank_line :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.line_done && blank);

  c_feed_fits :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.line_start && revs_now == 2'd1);

  c_feed_late :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.line_start && revs_now == 2'd2);

  c_rp_with_tp :
  cover property (@(posedge clk_i) disable iff (rst_i) track.tp_event && track.tp_pos == '0 && rp_q);

  c_rp_before_tp :
  cover property (@(posedge clk_i) disable iff (rst_i) track.tp_event && track.tp_pos == '0 && !rp_q);

  // The rules that keep a wrongly numbered pulse from ending a line.

  c_line_end_delayed :
  cover property (@(posedge clk_i) disable iff (rst_i) seq.line_done && hold_q);

  c_sync_then_rev_start :
  cover property (@(posedge clk_i) disable iff (rst_i) track.rev_start && fresh_sync);

  c_unchecked_rev_waits :
  cover property (@(posedge clk_i) disable iff (rst_i) rp_q && closed_q && track.synced && !began_checked && seq.state == SEQ_ARMED);

  c_sync_in_armed :
  cover property (@(posedge clk_i) disable iff (rst_i) track.synced && !synced_q && seq.state == SEQ_ARMED);

  // QUEUE at the flush edges and at the line edges.

  c_queue_before_stop :
  cover property (@(posedge clk_i) disable iff (rst_i) stop_accept && queue_q2);

  c_queue_after_stop :
  cover property (@(posedge clk_i) disable iff (rst_i) bank.queue_we && stop_q2 && seq.state == SEQ_STOPPED);

  c_queue_in_stall :
  cover property (@(posedge clk_i) disable iff (rst_i) queue_req && track.stall);

  c_queue_after_stall :
  cover property (@(posedge clk_i) disable iff (rst_i) bank.queue_we && stall_q);

  c_queue_before_stall :
  cover property (@(posedge clk_i) disable iff (rst_i) queue_q && track.stall);

  c_queue_at_arm :
  cover property (@(posedge clk_i) disable iff (rst_i) bank.queue_we && line.arm);

  c_queue_at_release :
  cover property (@(posedge clk_i) disable iff (rst_i) bank.queue_we && line.release_line);

  c_queue_at_cut :
  cover property (@(posedge clk_i) disable iff (rst_i) bank.queue_we && seq.line_abort && track.sync_err);

  c_two_queued :
  cover property (@(posedge clk_i) disable iff (rst_i) bank.state[0] == BANK_QUEUED && bank.state[1] == BANK_QUEUED);

  c_start_with_two :
  cover property (@(posedge clk_i) disable iff (rst_i) start_accept && bank.state[0] == BANK_QUEUED && bank.state[1] == BANK_QUEUED);

  // Interrupts.

  c_irq_line_done :
  cover property (@(posedge clk_i) disable iff (rst_i) irq_o && !irq_q && done_q2);

  c_irq_stall :
  cover property (@(posedge clk_i) disable iff (rst_i) irq_o && !irq_q && stall_q2);

  c_irq_sync :
  cover property (@(posedge clk_i) disable iff (rst_i) irq_o && !irq_q && sync_q2);

  c_cause_set_and_clear :
  cover property (@(posedge clk_i) disable iff (rst_i) cause_write && ((host.wdata[0] && seq.line_done) || (host.wdata[1] && track.stall) || (host.wdata[2] && track.sync_err)));

  // Refused accesses, one point per kind.

  c_err_unmapped :
  cover property (@(posedge clk_i) disable iff (rst_i) host.req && host.refuse && !mapped);

  c_err_partial_select :
  cover property (@(posedge clk_i) disable iff (rst_i) host.req && host.refuse && mapped && host.we && host.sel != SEL_ALL);

  c_err_read_only :
  cover property (@(posedge clk_i) disable iff (rst_i) host.req && host.refuse && host.we && (addr == ADDR_STATUS || addr == ADDR_PARAMS));

  c_err_bank_not_free :
  cover property (@(posedge clk_i) disable iff (rst_i) host.req && host.refuse && host.we && (to_entry || to_attr) && bank.state[target_bank] != BANK_FREE);

  c_err_command_clash :
  cover property (@(posedge clk_i) disable iff (rst_i) host.req && host.refuse && to_command && host.we && ((cmd_start && cmd_stop) || (cmd_stop && cmd_queue)));

  c_err_queue_not_free :
  cover property (@(posedge clk_i) disable iff (rst_i) host.req && host.refuse && to_command && host.we && cmd_queue && bank.state[cmd_bank] != BANK_FREE);

  c_err_queue_bad_bank :
  cover property (@(posedge clk_i) disable iff (rst_i) host.req && host.refuse && to_command && host.we && cmd_queue && bank.bad[cmd_bank]);

  c_err_queue_stop_clock :
  cover property (@(posedge clk_i) disable iff (rst_i) host.req && host.refuse && to_command && host.we && cmd_queue && stopping);

  c_err_setting_running :
  cover property (@(posedge clk_i) disable iff (rst_i) host.req && host.refuse && host.we && to_setting && cfg.run);

  c_err_positions_busy :
  cover property (@(posedge clk_i) disable iff (rst_i) host.req && host.refuse && host.we && addr == ADDR_POSITIONS && (bank.state[0] != BANK_FREE || bank.state[1] != BANK_FREE));

  c_err_out_of_range :
  cover property (@(posedge clk_i) disable iff (rst_i) host.req && host.refuse && host.we && out_of_range);

  c_err_start_intervals :
  cover property (@(posedge clk_i) disable iff (rst_i) start_loose);
endmodule
