// pdrum_regs: pundit_drum's register unit. Address decode and refusal rules for the front
// end's requests, the settings, RUNNING, the interrupt causes, STATUS.SYNC_FAULT and the irq_o
// flop, and the host side of the line buffer (entry and colour writes, QUEUE).
module pdrum_regs
  import pdrum_pkg::*;
#(
    parameter int COLUMNS = COLUMNS_DEFAULT
) (
    input  logic                clk_i,
    input  logic                rst_i,
           pcom_reg_if.regs     reg_port,
           pdrum_cfg_if.regs    cfg,
           pdrum_bank_if.regs   bank,
           pdrum_sensor_if.regs tp,
           pdrum_sensor_if.regs rp,
           pdrum_track_if.regs  track,
           pdrum_seq_if.regs    seq,
    output logic                irq_o
);

  localparam int WORD_ADDR_W = ADDR_W - WORD_LSB;
  localparam logic [WORD_ADDR_W-1:0] WORD_ATTR_FIRST = ADDR_ATTR_FIRST[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_ADDR_W-1:0] WORD_BANK0_FIRST = ADDR_BANK0_FIRST[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_ADDR_W-1:0] WORD_BANK1_FIRST = ADDR_BANK1_FIRST[ADDR_W-1:WORD_LSB];
  localparam logic [HOST_W-1:0] WORD_NONE = '0;
  localparam int BANK_ZERO = 0;
  localparam int BANK_ONE = 1;
  localparam logic [CAUSE_W-1:0] CAUSES_NONE = '0;
  localparam logic [COLUMNS_FIELD_W-1:0] COLUMNS_WORD = COLUMNS_FIELD_W'(COLUMNS);
  localparam logic [POSITIONS_W-1:0] POSITIONS_LOW = POSITIONS_W'(POSITIONS_MIN);
  localparam logic [POSITIONS_W-1:0] POSITIONS_HIGH = POSITIONS_W'(POSITIONS_MAX);
  localparam logic [MAX_SIMUL_W-1:0] MAX_SIMUL_LOW = MAX_SIMUL_W'(MAX_SIMUL_MIN);
  localparam logic [FILTER_W-1:0] FILTER_LOW = FILTER_W'(FILTER_MIN);
  localparam logic [DELAY_W-1:0] DELAY_LOW = DELAY_W'(DELAY_MIN);
  localparam logic [ON_TIME_W-1:0] ON_TIME_LOW = ON_TIME_W'(ON_TIME_MIN);
  localparam logic [LONG_TIME_W-1:0] LONG_TIME_LOW = LONG_TIME_W'(LONG_TIME_MIN);
  localparam logic [IDLE_TIME_W-1:0] IDLE_TIME_LOW = IDLE_TIME_W'(IDLE_TIME_MIN);
  localparam logic [INTERVAL_W-1:0] INTERVAL_LOW = INTERVAL_W'(INTERVAL_MIN);

  // Address decode. Attribute and bank windows are word offsets from their first word; an
  // offset past the window's end, including an address below it, is unmapped.
  logic [     ADDR_W-1:0] byte_addr;
  logic [WORD_ADDR_W-1:0] attr_offset;
  logic [WORD_ADDR_W-1:0] bank0_offset;
  logic [WORD_ADDR_W-1:0] bank1_offset;
  logic                   hit_status;
  logic                   hit_command;
  logic                   hit_irq_en;
  logic                   hit_irq_cause;
  logic                   hit_positions;
  logic                   hit_max_simul;
  logic                   hit_filter;
  logic                   hit_delay;
  logic                   hit_on_time;
  logic                   hit_feed_time;
  logic                   hit_spinup_time;
  logic                   hit_stall_time;
  logic                   hit_idle_time;
  logic                   hit_min_interval;
  logic                   hit_max_interval;
  logic                   hit_params;
  logic                   hit_attr;
  logic                   hit_bank0;
  logic                   hit_bank1;
  logic                   hit_setting;
  logic                   mapped;

  assign byte_addr = {reg_port.adr, {WORD_LSB{1'b0}}};
  assign attr_offset = reg_port.adr - WORD_ATTR_FIRST;
  assign bank0_offset = reg_port.adr - WORD_BANK0_FIRST;
  assign bank1_offset = reg_port.adr - WORD_BANK1_FIRST;
  assign hit_status = byte_addr == ADDR_STATUS;
  assign hit_command = byte_addr == ADDR_COMMAND;
  assign hit_irq_en = byte_addr == ADDR_IRQ_EN;
  assign hit_irq_cause = byte_addr == ADDR_IRQ_CAUSE;
  assign hit_positions = byte_addr == ADDR_POSITIONS;
  assign hit_max_simul = byte_addr == ADDR_MAX_SIMUL;
  assign hit_filter = byte_addr == ADDR_FILTER;
  assign hit_delay = byte_addr == ADDR_DELAY;
  assign hit_on_time = byte_addr == ADDR_ON_TIME;
  assign hit_feed_time = byte_addr == ADDR_FEED_TIME;
  assign hit_spinup_time = byte_addr == ADDR_SPINUP_TIME;
  assign hit_stall_time = byte_addr == ADDR_STALL_TIME;
  assign hit_idle_time = byte_addr == ADDR_IDLE_TIME;
  assign hit_min_interval = byte_addr == ADDR_MIN_INTERVAL;
  assign hit_max_interval = byte_addr == ADDR_MAX_INTERVAL;
  assign hit_params = byte_addr == ADDR_PARAMS;
  assign hit_attr = attr_offset < WORD_ADDR_W'(NUM_BANKS);
  assign hit_bank0 = bank0_offset < WORD_ADDR_W'(COLUMNS);
  assign hit_bank1 = bank1_offset < WORD_ADDR_W'(COLUMNS);
  assign hit_setting = hit_positions | hit_max_simul | hit_filter | hit_delay | hit_on_time
                     | hit_feed_time | hit_spinup_time | hit_stall_time | hit_idle_time
                     | hit_min_interval | hit_max_interval;
  assign mapped = hit_status | hit_command | hit_irq_en | hit_irq_cause | hit_setting
                | hit_params | hit_attr | hit_bank0 | hit_bank1;

  // Write data fields.
  logic   [POSITIONS_W-1:0] wr_positions;
  logic   [MAX_SIMUL_W-1:0] wr_max_simul;
  logic   [   FILTER_W-1:0] wr_tp_width;
  logic   [   FILTER_W-1:0] wr_rp_width;
  logic   [    DELAY_W-1:0] wr_delay;
  logic   [  ON_TIME_W-1:0] wr_on_time;
  logic   [LONG_TIME_W-1:0] wr_long_time;
  logic   [IDLE_TIME_W-1:0] wr_idle_time;
  logic   [ INTERVAL_W-1:0] wr_interval;
  logic   [    CAUSE_W-1:0] wr_causes;
  logic                     wr_start;
  logic                     wr_stop;
  logic                     wr_queue;
  logic   [ BANK_IDX_W-1:0] wr_queue_bank;
  entry_t                   wr_entry;

  assign wr_positions = reg_port.wdata[POSITIONS_LSB+:POSITIONS_W];
  assign wr_max_simul = reg_port.wdata[MAX_SIMUL_LSB+:MAX_SIMUL_W];
  assign wr_tp_width = reg_port.wdata[FILTER_TP_LSB+:FILTER_W];
  assign wr_rp_width = reg_port.wdata[FILTER_RP_LSB+:FILTER_W];
  assign wr_delay = reg_port.wdata[DELAY_LSB+:DELAY_W];
  assign wr_on_time = reg_port.wdata[ON_TIME_LSB+:ON_TIME_W];
  assign wr_long_time = reg_port.wdata[LONG_TIME_LSB+:LONG_TIME_W];
  assign wr_idle_time = reg_port.wdata[IDLE_TIME_W-1:0];
  assign wr_interval = reg_port.wdata[INTERVAL_LSB+:INTERVAL_W];
  assign wr_causes = reg_port.wdata[CAUSE_W-1:0];
  assign wr_start = reg_port.wdata[COMMAND_START];
  assign wr_stop = reg_port.wdata[COMMAND_STOP];
  assign wr_queue = reg_port.wdata[COMMAND_QUEUE];
  assign wr_queue_bank = reg_port.wdata[COMMAND_BANK+:BANK_IDX_W];
  assign wr_entry = '{
          print: reg_port.wdata[ENTRY_PRINT],
          pos: reg_port.wdata[ENTRY_POS_MSB:ENTRY_POS_LSB]
      };

  // The bank an access or a QUEUE names, and the column of an entry access.
  logic [BANK_IDX_W-1:0] access_bank;
  logic [ COL_IDX_W-1:0] access_col;
  logic                  access_bank_free;
  logic                  queue_bank_free;
  logic                  banks_free;

  always_comb begin
    if (hit_command) begin
      access_bank = wr_queue_bank;
    end else if (hit_attr) begin
      access_bank = attr_offset[BANK_IDX_W-1:0];
    end else begin
      access_bank = BANK_IDX_W'(hit_bank1);
    end
  end

  assign access_col = hit_bank1 ? bank1_offset[COL_IDX_W-1:0] : bank0_offset[COL_IDX_W-1:0];
  assign access_bank_free = bank.state[access_bank] == BANK_FREE;
  assign queue_bank_free = bank.state[wr_queue_bank] == BANK_FREE;
  assign banks_free = (bank.state[BANK_ZERO] == BANK_FREE) & (bank.state[BANK_ONE] == BANK_FREE);

  // Refusal rules, each taken in the accepting clock.
  logic running_q;
  logic bad_select;
  logic read_only;
  logic bank_locked;
  logic command_clash;
  logic intervals_loose;
  logic start_refused;
  logic stop_clock;
  logic queue_refused;
  logic setting_locked;
  logic positions_locked;
  logic out_of_range;
  logic refuse;

  assign bad_select = reg_port.sel != SEL_ALL;
  assign read_only = hit_status | hit_params;
  assign bank_locked = (hit_attr | hit_bank0 | hit_bank1) & ~access_bank_free;
  assign command_clash = hit_command & ((wr_start & wr_stop) | (wr_stop & wr_queue));
  // The drum never runs with interval checks that could miss a pulse (intervals_loose below).
  assign start_refused = hit_command & wr_start & intervals_loose;
  // A QUEUE in a clock in which the sequencer stops (a stall, or RUNNING 0 outside STOPPED)
  // would be flushed at the edge that accepts it.
  assign stop_clock = track.stall | (~running_q & (seq.state != SEQ_STOPPED));
  assign queue_refused = hit_command & wr_queue
                       & (~queue_bank_free | bank.bad[wr_queue_bank] | stop_clock);
  assign setting_locked = hit_setting & running_q;
  assign positions_locked = hit_positions & ~banks_free;
  assign out_of_range = (hit_positions & ((wr_positions < POSITIONS_LOW)
                                          | (wr_positions > POSITIONS_HIGH)))
                      | (hit_max_simul & (wr_max_simul < MAX_SIMUL_LOW))
                      | (hit_filter & ((wr_tp_width < FILTER_LOW) | (wr_rp_width < FILTER_LOW)))
                      | (hit_delay & (wr_delay < DELAY_LOW))
                      | (hit_on_time & (wr_on_time < ON_TIME_LOW))
                      | ((hit_feed_time | hit_spinup_time | hit_stall_time)
                         & (wr_long_time < LONG_TIME_LOW))
                      | (hit_idle_time & (wr_idle_time < IDLE_TIME_LOW))
                      | ((hit_min_interval | hit_max_interval) & (wr_interval < INTERVAL_LOW));
  assign refuse = ~mapped
                | (reg_port.we & (bad_select | read_only | bank_locked | command_clash
                                  | start_refused | queue_refused | setting_locked
                                  | positions_locked | out_of_range));
  assign reg_port.refuse = refuse;

  logic do_write;
  assign do_write = reg_port.req & reg_port.we & ~refuse;

  // Settings: written only while RUNNING is 0, so each run uses one set of timings.
  logic [POSITIONS_W-1:0] positions_q;
  logic [MAX_SIMUL_W-1:0] max_simul_q;
  logic [   FILTER_W-1:0] tp_width_q;
  logic [   FILTER_W-1:0] rp_width_q;
  logic [    DELAY_W-1:0] delay_q;
  logic [  ON_TIME_W-1:0] on_time_q;
  logic [LONG_TIME_W-1:0] feed_time_q;
  logic [LONG_TIME_W-1:0] spinup_time_q;
  logic [LONG_TIME_W-1:0] stall_time_q;
  logic [IDLE_TIME_W-1:0] idle_time_q;
  logic [ INTERVAL_W-1:0] min_interval_q;
  logic [ INTERVAL_W-1:0] max_interval_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      positions_q    <= POSITIONS_RESET;
      max_simul_q    <= MAX_SIMUL_RESET;
      tp_width_q     <= FILTER_RESET;
      rp_width_q     <= FILTER_RESET;
      delay_q        <= DELAY_RESET;
      on_time_q      <= ON_TIME_RESET;
      feed_time_q    <= FEED_TIME_RESET;
      spinup_time_q  <= SPINUP_TIME_RESET;
      stall_time_q   <= STALL_TIME_RESET;
      idle_time_q    <= IDLE_TIME_RESET;
      min_interval_q <= MIN_INTERVAL_RESET;
      max_interval_q <= MAX_INTERVAL_RESET;
    end else if (do_write) begin
      if (hit_positions) begin
        positions_q <= wr_positions;
      end
      if (hit_max_simul) begin
        max_simul_q <= wr_max_simul;
      end
      if (hit_filter) begin
        tp_width_q <= wr_tp_width;
        rp_width_q <= wr_rp_width;
      end
      if (hit_delay) begin
        delay_q <= wr_delay;
      end
      if (hit_on_time) begin
        on_time_q <= wr_on_time;
      end
      if (hit_feed_time) begin
        feed_time_q <= wr_long_time;
      end
      if (hit_spinup_time) begin
        spinup_time_q <= wr_long_time;
      end
      if (hit_stall_time) begin
        stall_time_q <= wr_long_time;
      end
      if (hit_idle_time) begin
        idle_time_q <= wr_idle_time;
      end
      if (hit_min_interval) begin
        min_interval_q <= wr_interval;
      end
      if (hit_max_interval) begin
        max_interval_q <= wr_interval;
      end
    end
  end

  // With MAX_INTERVAL >= 2 * MIN_INTERVAL the double interval of a missing pulse, or both parts
  // of an interval split by an extra one, could pass as legal and a pulse be numbered wrong.
  // Both operands are settings, so the compare settles from flops, beside the Wishbone path.
  assign intervals_loose = {1'b0, max_interval_q} >= {min_interval_q, 1'b0};

  // RUNNING: a stall clears it whatever the host writes in the same clock.
  logic do_start;
  logic do_stop;
  assign do_start = do_write & hit_command & wr_start;
  assign do_stop  = do_write & hit_command & wr_stop;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      running_q <= 1'b0;
    end else if (track.stall) begin
      running_q <= 1'b0;
    end else if (do_start) begin
      running_q <= 1'b1;
    end else if (do_stop) begin
      running_q <= 1'b0;
    end
  end

  // Interrupts: a cause that sets at the same edge as its clear stays set.
  logic [CAUSE_W-1:0] irq_en_q;
  logic [CAUSE_W-1:0] cause_q;
  logic [CAUSE_W-1:0] cause_set;
  logic [CAUSE_W-1:0] cause_clear;

  always_comb begin
    cause_set = CAUSES_NONE;
    cause_set[CAUSE_LINE_DONE] = seq.line_done;
    cause_set[CAUSE_STALL] = track.stall;
    cause_set[CAUSE_SYNC] = track.sync_err;
  end

  assign cause_clear = (do_write & hit_irq_cause) ? wr_causes : CAUSES_NONE;

  // STATUS.SYNC_FAULT: the kind of the last SYNC fault, loaded at the edge SYNC sets.
  sync_fault_e sync_fault_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      sync_fault_q <= SYNC_FAULT_NONE;
    end else if (track.sync_err) begin
      sync_fault_q <= track.sync_kind;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      irq_en_q <= CAUSES_NONE;
      cause_q  <= CAUSES_NONE;
      irq_o    <= 1'b0;
    end else begin
      if (do_write & hit_irq_en) begin
        irq_en_q <= wr_causes;
      end
      cause_q <= (cause_q & ~cause_clear) | cause_set;
      irq_o   <= |(cause_q & irq_en_q);
    end
  end

  // Read data; fields not listed read 0.
  logic [HOST_W-1:0] rdata;

  always_comb begin
    rdata = WORD_NONE;
    if (hit_status) begin
      rdata[STATUS_RUNNING] = running_q;
      rdata[STATUS_SYNCED] = track.synced;
      rdata[STATUS_TP_LEVEL] = tp.level;
      rdata[STATUS_RP_LEVEL] = rp.level;
      rdata[STATUS_STATE_MSB:STATUS_STATE_LSB] = seq.state;
      rdata[STATUS_NEXT] = bank.next_bank;
      rdata[STATUS_BANK0_MSB:STATUS_BANK0_LSB] = bank.state[BANK_ZERO];
      rdata[STATUS_BANK1_MSB:STATUS_BANK1_LSB] = bank.state[BANK_ONE];
      rdata[STATUS_SYNC_FAULT_MSB:STATUS_SYNC_FAULT_LSB] = sync_fault_q;
      rdata[STATUS_TP_COUNT_MSB:STATUS_TP_COUNT_LSB] = track.tp_count;
      rdata[STATUS_LINE_REVS_MSB:STATUS_LINE_REVS_LSB] = seq.line_revs;
    end
    if (hit_irq_en) begin
      rdata[CAUSE_W-1:0] = irq_en_q;
    end
    if (hit_irq_cause) begin
      rdata[CAUSE_W-1:0] = cause_q;
    end
    if (hit_positions) begin
      rdata[POSITIONS_LSB+:POSITIONS_W] = positions_q;
    end
    if (hit_max_simul) begin
      rdata[MAX_SIMUL_LSB+:MAX_SIMUL_W] = max_simul_q;
    end
    if (hit_filter) begin
      rdata[FILTER_TP_LSB+:FILTER_W] = tp_width_q;
      rdata[FILTER_RP_LSB+:FILTER_W] = rp_width_q;
    end
    if (hit_delay) begin
      rdata[DELAY_LSB+:DELAY_W] = delay_q;
    end
    if (hit_on_time) begin
      rdata[ON_TIME_LSB+:ON_TIME_W] = on_time_q;
    end
    if (hit_feed_time) begin
      rdata[LONG_TIME_LSB+:LONG_TIME_W] = feed_time_q;
    end
    if (hit_spinup_time) begin
      rdata[LONG_TIME_LSB+:LONG_TIME_W] = spinup_time_q;
    end
    if (hit_stall_time) begin
      rdata[LONG_TIME_LSB+:LONG_TIME_W] = stall_time_q;
    end
    if (hit_idle_time) begin
      rdata[IDLE_TIME_W-1:0] = idle_time_q;
    end
    if (hit_min_interval) begin
      rdata[INTERVAL_LSB+:INTERVAL_W] = min_interval_q;
    end
    if (hit_max_interval) begin
      rdata[INTERVAL_LSB+:INTERVAL_W] = max_interval_q;
    end
    if (hit_params) begin
      rdata[PARAMS_COLUMNS_LSB+:COLUMNS_FIELD_W] = COLUMNS_WORD;
    end
    if (hit_attr) begin
      rdata[ATTR_RED] = bank.red[access_bank];
    end
    if (hit_bank0 | hit_bank1) begin
      rdata[ENTRY_PRINT] = bank.rentry.print;
      rdata[ENTRY_POS_MSB:ENTRY_POS_LSB] = bank.rentry.pos;
    end
  end

  assign reg_port.rdata = rdata;

  // Line-buffer host side.
  assign bank.bank = access_bank;
  assign bank.idx = access_col;
  assign bank.entry_we = do_write & (hit_bank0 | hit_bank1);
  assign bank.wentry = wr_entry;
  assign bank.attr_we = do_write & hit_attr;
  assign bank.wred = reg_port.wdata[ATTR_RED];
  assign bank.queue_we = do_write & hit_command & wr_queue;

  // Settings to the other units.
  assign cfg.run = running_q;
  assign cfg.positions = positions_q;
  assign cfg.max_simul = max_simul_q;
  assign cfg.delay = delay_q;
  assign cfg.on_time = on_time_q;
  assign cfg.feed_time = feed_time_q;
  assign cfg.spinup_time = spinup_time_q;
  assign cfg.stall_time = stall_time_q;
  assign cfg.idle_time = idle_time_q;
  assign cfg.min_interval = min_interval_q;
  assign cfg.max_interval = max_interval_q;
  assign tp.width = tp_width_q;
  assign rp.width = rp_width_q;

endmodule
