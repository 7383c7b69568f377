// pdrum_gls_tb: gate-level test of the synthesized pundit_drum netlist in Icarus. From X it
// checks that reset turns every drum output off and leaves every control output known, that
// START is refused with the reset interval pair, then prints one line over Wishbone on a drum
// driven here and checks each hammer, the colour, the feed and the motor against the clocks of
// the chapter's tracker, firing pipeline and line sequencer.
module pdrum_gls_tb;

  // The flow lays the block out at the most columns.
  parameter int COLUMNS = 24;

  // The register map of the chapter, typed here (Icarus does not read the package).
  localparam logic [11:0] ADDR_STATUS = 12'h000;
  localparam logic [11:0] ADDR_COMMAND = 12'h004;
  localparam logic [11:0] ADDR_IRQ_EN = 12'h008;
  localparam logic [11:0] ADDR_IRQ_CAUSE = 12'h00C;
  localparam logic [11:0] ADDR_POSITIONS = 12'h010;
  localparam logic [11:0] ADDR_MAX_SIMUL = 12'h014;
  localparam logic [11:0] ADDR_FILTER = 12'h018;
  localparam logic [11:0] ADDR_DELAY = 12'h01C;
  localparam logic [11:0] ADDR_ON_TIME = 12'h020;
  localparam logic [11:0] ADDR_FEED_TIME = 12'h024;
  localparam logic [11:0] ADDR_SPINUP_TIME = 12'h028;
  localparam logic [11:0] ADDR_STALL_TIME = 12'h02C;
  localparam logic [11:0] ADDR_IDLE_TIME = 12'h030;
  localparam logic [11:0] ADDR_MIN_INTERVAL = 12'h038;
  localparam logic [11:0] ADDR_MAX_INTERVAL = 12'h03C;
  localparam logic [11:0] ADDR_ATTR0 = 12'h040;
  localparam logic [11:0] ADDR_BANK0_FIRST = 12'h100;
  localparam logic [3:0] SEL_ALL = 4'b1111;
  localparam int STATUS_RUNNING = 0;
  localparam int STATUS_STATE_LSB = 4;
  localparam int STATUS_BANK0_LSB = 8;
  localparam int STATUS_LINE_REVS_LSB = 24;
  localparam int COMMAND_START = 0;
  localparam int COMMAND_STOP = 1;
  localparam int COMMAND_QUEUE = 2;
  localparam int CAUSE_LINE_DONE = 0;
  localparam int FILTER_RP_LSB = 16;
  localparam int ENTRY_PRINT = 4;
  localparam int ATTR_RED = 0;
  localparam logic [2:0] STATE_ARMED = 3'd4;
  localparam int BANK_FREE = 0;

  localparam real CLK_HALF_NS = 1.25;
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_KNOWN_CYCLES = 64;
  localparam int RESPONSE_TIMEOUT = 8;
  localparam int STATE_TIMEOUT = 400;
  localparam int MAX_REPORTED = 8;
  localparam int WORD_BYTES = 4;
  localparam logic [31:0] WORD_NONE = 32'h0;

  // The line: POSITIONS 4, both filters N = 1, DELAY 5, ON_TIME 3, at most 4 hammers per
  // pulse, so the six columns of a position strike over two revolutions.
  localparam int TEST_POSITIONS = 4;
  localparam int TEST_WIDTH = 1;
  localparam int TEST_DELAY = 5;
  localparam int TEST_ON_TIME = 3;
  localparam int TEST_MAX_SIMUL = 4;
  localparam int TEST_FEED_TIME = 10;
  localparam int TEST_SPINUP_TIME = 20;
  localparam int TEST_STALL_TIME = 100_000;
  localparam int TEST_IDLE_TIME = 100_000;
  // The drum: one timing mark every MARK_PERIOD clocks, each seen for MARK_CLOCKS edges; the
  // reset mark is seen at the same edges as position 0's. It turns from the ARMED state on and
  // keeps turning until the STOP, so no interval ends long.
  localparam int MARK_PERIOD = 40;
  localparam int MARK_CLOCKS = 2;
  // The chapter's interval pair for a nominal interval of 40 clocks, 10% speed tolerance and 2
  // clocks of jitter: floor(36) - 2 and ceil(44) + 2, 46 below 2 x 34.
  localparam int TEST_MIN_INTERVAL = 34;
  localparam int TEST_MAX_INTERVAL = 46;
  // Revolutions whose mark edges are kept. The first reset pulse synchronizes, with no timing
  // pulse seen before it, so its revolution is not fully checked; the second closes that one
  // (no rev_start) and begins a checked one; the third starts the line, which strikes in
  // revolutions 2 and 3.
  localparam int FIRST_PRINT_REV = 2;
  localparam int TEST_REVS = 5;
  localparam int NO_PRINT_COLUMN = COLUMNS / 2;
  localparam int NO_EDGE = -1;

  logic               clk;
  logic               rst;
  logic [       11:2] wb_adr;
  logic [        3:0] wb_sel;
  logic               wb_cyc;
  logic               wb_stb;
  logic               wb_we;
  logic [       31:0] wb_dat_w;
  logic [       31:0] wb_dat_r;
  logic               wb_ack;
  logic               wb_err;
  logic               tp;
  logic               rp;
  logic [COLUMNS-1:0] hammer;
  logic               color;
  logic               feed;
  logic               motor;
  logic               irq;

  pundit_drum u_dut (
      .clk_i   (clk),
      .rst_i   (rst),
      .wb_adr_i(wb_adr),
      .wb_sel_i(wb_sel),
      .wb_cyc_i(wb_cyc),
      .wb_stb_i(wb_stb),
      .wb_we_i (wb_we),
      .wb_dat_i(wb_dat_w),
      .wb_dat_o(wb_dat_r),
      .wb_ack_o(wb_ack),
      .wb_err_o(wb_err),
      .tp_i    (tp),
      .rp_i    (rp),
      .hammer_o(hammer),
      .color_o (color),
      .feed_o  (feed),
      .motor_o (motor),
      .irq_o   (irq)
  );

  // Every output but the read data, each known whenever the block is out of reset.
  logic [COLUMNS+5:0] control_outputs;
  assign control_outputs = {wb_ack, wb_err, irq, color, feed, motor, hammer};

  initial begin
    clk = 1'b0;
    forever begin
      #(CLK_HALF_NS) clk = ~clk;
    end
  end

  // Clock n is the one after edge n; the testbench drives and samples at the falling edge.
  int edge_count;
  always @(posedge clk) begin
    edge_count <= edge_count + 1;
  end

  logic monitor_on;
  int   monitor_errors;
  always @(negedge clk) begin
    if (monitor_on && $isunknown(control_outputs)) begin
      monitor_errors <= monitor_errors + 1;
      if (monitor_errors < MAX_REPORTED) begin
        $display(
            "  clock %0d: control output unknown: ack=%b err=%b irq=%b color=%b feed=%b motor=%b hammer=%b",
            edge_count, wb_ack, wb_err, irq, color, feed, motor, hammer);
      end
    end
  end

  // Every hammer pulse: its first clock and its length; a second pulse of a column counts.
  int pulse_count  [COLUMNS];
  int pulse_first  [COLUMNS];
  int pulse_length [COLUMNS];
  int pulse_running[COLUMNS];
  always @(negedge clk) begin
    for (int col = 0; col < COLUMNS; col++) begin
      if (hammer[col] === 1'b1) begin
        if (pulse_running[col] == 0) begin
          pulse_count[col]++;
          if (pulse_count[col] == 1) begin
            pulse_first[col] = edge_count;
          end
        end
        pulse_running[col]++;
      end else if (pulse_running[col] != 0) begin
        if (pulse_count[col] == 1) begin
          pulse_length[col] = pulse_running[col];
        end
        pulse_running[col] = 0;
      end
    end
  end

  int failed_checks;
  int check_errors;

  task automatic report(input string name);
    if (check_errors == 0) begin
      $display("PASS gls-drum.%s", name);
    end else begin
      $display("FAIL gls-drum.%s (%0d errors)", name, check_errors);
      failed_checks++;
    end
    check_errors = 0;
  endtask

  task automatic expect_value(input string what, input int got, input int want);
    if (got != want) begin
      $display("  %s: %0d, expected %0d", what, got, want);
      check_errors++;
    end
  endtask

  task automatic expect_bit(input string what, input logic got, input logic want);
    if (got !== want) begin
      $display("  clock %0d: %s is %b, expected %b", edge_count, what, got, want);
      check_errors++;
    end
  endtask

  // Wishbone B4 classic master: drives between edges and holds the request until the
  // response, then drops the strobe before the next edge. Returns in the response clock.
  task automatic wb_transfer(input logic [11:0] byte_addr, input logic write,
                             input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
    int waited;
    wb_adr   = byte_addr[11:2];
    wb_we    = write;
    wb_dat_w = wdata;
    wb_sel   = SEL_ALL;
    wb_cyc   = 1'b1;
    wb_stb   = 1'b1;
    waited   = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (wb_ack !== 1'b1 && wb_err !== 1'b1 && waited < RESPONSE_TIMEOUT);
    if (wb_ack !== 1'b1 && wb_err !== 1'b1) begin
      $display("  no response at address %h in %0d clocks", byte_addr, RESPONSE_TIMEOUT);
      check_errors++;
    end
    rdata  = wb_dat_r;
    err    = wb_err;
    wb_cyc = 1'b0;
    wb_stb = 1'b0;
    wb_we  = 1'b0;
  endtask

  task automatic wb_write(input logic [11:0] byte_addr, input logic [31:0] wdata);
    logic [31:0] unused_rdata;
    logic        err;
    wb_transfer(byte_addr, 1'b1, wdata, unused_rdata, err);
    if (err !== 1'b0) begin
      $display("  write %h to %h: ERR", wdata, byte_addr);
      check_errors++;
    end
  endtask

  task automatic wb_read(input logic [11:0] byte_addr, output logic [31:0] rdata);
    logic err;
    wb_transfer(byte_addr, 1'b0, WORD_NONE, rdata, err);
    if (err !== 1'b0) begin
      $display("  read %h: ERR", byte_addr);
      check_errors++;
    end
  endtask

  task automatic wait_state(input logic [2:0] want);
    logic [31:0] status;
    int          waited;
    waited = 0;
    do begin
      wb_read(ADDR_STATUS, status);
      waited++;
    end while (status[STATUS_STATE_LSB+:3] !== want && waited < STATE_TIMEOUT);
    if (status[STATUS_STATE_LSB+:3] !== want) begin
      $display("  state %0d not reached in %0d reads: STATUS %h", want, STATE_TIMEOUT, status);
      check_errors++;
    end
  endtask

  // The line: every column prints at position (3k + 1) mod 4 but one, which is "no print".
  function automatic int column_pos(input int col);
    return (3 * col + 1) % TEST_POSITIONS;
  endfunction

  function automatic logic column_prints(input int col);
    return col != NO_PRINT_COLUMN;
  endfunction

  // The drum, while drum_on: each mark's tp_i is first seen at the edge after the falling edge
  // that raises it; the first TEST_REVS revolutions' edges are kept, drum_revs counts them.
  int   mark_edge [TEST_REVS][TEST_POSITIONS];
  logic drum_on;
  int   drum_revs;
  initial begin
    tp        = 1'b0;
    rp        = 1'b0;
    drum_on   = 1'b0;
    drum_revs = 0;
    wait (drum_on === 1'b1);
    @(negedge clk);
    while (drum_on === 1'b1) begin
      for (int pos = 0; pos < TEST_POSITIONS; pos++) begin
        if (drum_revs < TEST_REVS) begin
          mark_edge[drum_revs][pos] = edge_count + 1;
        end
        tp = 1'b1;
        rp = pos == 0;
        repeat (MARK_CLOCKS) begin
          @(negedge clk);
        end
        tp = 1'b0;
        rp = 1'b0;
        repeat (MARK_PERIOD - MARK_CLOCKS) begin
          @(negedge clk);
        end
      end
      drum_revs++;
    end
  end

  // Expected strikes from the chapter: from the line's first revolution, at each timing pulse
  // the lowest columns still to print at its position, MAX_SIMUL at most (every timer is idle
  // again by the next pulse, as DELAY + ON_TIME is below MARK_PERIOD), on from clock
  // c + N + 1 + DELAY. The line ends at X = max(X0, E + MIN_INTERVAL): X0 the clock the last
  // hammer is off, E the last filtered timing edge before it (short_window low from there).
  int want_first[COLUMNS];
  int want_revs;
  int want_end;
  int want_line_end;
  task automatic expected_strikes();
    logic [COLUMNS-1:0] todo;
    int                 picked;
    int                 last_edge;
    for (int col = 0; col < COLUMNS; col++) begin
      todo[col] = column_prints(col);
      want_first[col] = NO_EDGE;
    end
    want_revs = 0;
    want_end  = NO_EDGE;
    for (int rev = FIRST_PRINT_REV; rev < TEST_REVS; rev++) begin
      if (todo != '0) begin
        want_revs = rev - FIRST_PRINT_REV + 1;
      end
      for (int pos = 0; pos < TEST_POSITIONS; pos++) begin
        picked = 0;
        for (int col = 0; col < COLUMNS; col++) begin
          if (todo[col] && column_pos(col) == pos && picked < TEST_MAX_SIMUL) begin
            todo[col] = 1'b0;
            picked++;
            want_first[col] = mark_edge[rev][pos] + TEST_WIDTH + 1 + TEST_DELAY;
            want_end = want_first[col] + TEST_ON_TIME;
          end
        end
      end
    end
    last_edge = NO_EDGE;
    for (int rev = 0; rev < TEST_REVS; rev++) begin
      for (int pos = 0; pos < TEST_POSITIONS; pos++) begin
        if (mark_edge[rev][pos] + TEST_WIDTH + 1 < want_end) begin
          last_edge = mark_edge[rev][pos] + TEST_WIDTH + 1;
        end
      end
    end
    want_line_end = want_end;
    if (last_edge + TEST_MIN_INTERVAL > want_line_end) begin
      want_line_end = last_edge + TEST_MIN_INTERVAL;
    end
  endtask

  task automatic program_line();
    logic [31:0] entry;
    wb_write(ADDR_POSITIONS, 32'(TEST_POSITIONS));
    wb_write(ADDR_MAX_SIMUL, 32'(TEST_MAX_SIMUL));
    wb_write(ADDR_FILTER, (32'(TEST_WIDTH) << FILTER_RP_LSB) | 32'(TEST_WIDTH));
    wb_write(ADDR_DELAY, 32'(TEST_DELAY));
    wb_write(ADDR_ON_TIME, 32'(TEST_ON_TIME));
    wb_write(ADDR_FEED_TIME, 32'(TEST_FEED_TIME));
    wb_write(ADDR_SPINUP_TIME, 32'(TEST_SPINUP_TIME));
    wb_write(ADDR_STALL_TIME, 32'(TEST_STALL_TIME));
    wb_write(ADDR_IDLE_TIME, 32'(TEST_IDLE_TIME));
    wb_write(ADDR_IRQ_EN, 32'(1) << CAUSE_LINE_DONE);
    wb_write(ADDR_ATTR0, 32'(1) << ATTR_RED);
    for (int col = 0; col < COLUMNS; col++) begin
      entry = (32'(column_prints(col)) << ENTRY_PRINT) | 32'(column_pos(col));
      wb_write(ADDR_BANK0_FIRST + 12'(col * WORD_BYTES), entry);
    end
    for (int col = 0; col < COLUMNS; col++) begin
      wb_read(ADDR_BANK0_FIRST + 12'(col * WORD_BYTES), entry);
      expect_value($sformatf("BANK0[%0d] read back", col), int'(entry), int'((32'(column_prints(col
                   )) << ENTRY_PRINT) | 32'(column_pos(col))));
    end
  endtask

  // START with the reset pair (MAX_INTERVAL >= 2 x MIN_INTERVAL) is refused and leaves RUNNING
  // 0; the chapter's pair for this drum is then written.
  task automatic start_refused();
    logic [31:0] word;
    logic        err;
    wb_transfer(ADDR_COMMAND, 1'b1, 32'(1) << COMMAND_START, word, err);
    expect_bit("ERR for START with the reset interval pair", err, 1'b1);
    wb_read(ADDR_STATUS, word);
    expect_bit("STATUS.RUNNING after the refused START", word[STATUS_RUNNING], 1'b0);
    wb_write(ADDR_MIN_INTERVAL, 32'(TEST_MIN_INTERVAL));
    wb_write(ADDR_MAX_INTERVAL, 32'(TEST_MAX_INTERVAL));
  endtask

  task automatic print_line();
    logic [31:0] word;
    int          queue_edge;
    int          armed_clock;
    wb_write(ADDR_COMMAND, 32'(1) << COMMAND_START);
    wb_write(ADDR_COMMAND, 32'(1) << COMMAND_QUEUE);
    // The response clock: the QUEUE was accepted at the edge that began it.
    queue_edge = edge_count;
    expect_bit("motor_o in the QUEUE's ACK clock", motor, 1'b0);
    @(negedge clk);
    expect_bit("motor_o at QUEUE + 1", motor, 1'b1);
    // SPINUP from QUEUE + 1 for SPINUP_TIME clocks, READY, then ARMED with the colour.
    while (edge_count < queue_edge + TEST_SPINUP_TIME + 1) begin
      expect_bit("color_o in SPINUP", color, 1'b0);
      @(negedge clk);
    end
    @(negedge clk);
    armed_clock = edge_count;
    expect_bit("color_o when ARMED (RED 1)", color, 1'b1);
    wait_state(STATE_ARMED);
    expect_value("clock of ARMED", armed_clock, queue_edge + TEST_SPINUP_TIME + 2);
    drum_on = 1'b1;
    wait (drum_revs == TEST_REVS);
    expected_strikes();
    for (int col = 0; col < COLUMNS; col++) begin
      expect_value($sformatf("hammer %0d pulses", col), pulse_count[col], column_prints(col
                   ) ? 1 : 0);
      if (column_prints(col)) begin
        expect_value($sformatf("hammer %0d first clock", col), pulse_first[col], want_first[col]);
        expect_value($sformatf("hammer %0d clocks on", col), pulse_length[col], TEST_ON_TIME);
      end
    end
    $display("  %0d columns struck in %0d revolutions, last hammer off in clock %0d, line end %0d",
             COLUMNS - 1, want_revs, want_end, want_line_end);
    wb_read(ADDR_STATUS, word);
    expect_value("STATUS.LINE_REVS", int'(word[STATUS_LINE_REVS_LSB+:5]), want_revs);
    expect_value("STATUS.BANK0", int'(word[STATUS_BANK0_LSB+:2]), BANK_FREE);
    wb_read(ADDR_IRQ_CAUSE, word);
    expect_value("IRQ_CAUSE", int'(word), 1 << CAUSE_LINE_DONE);
    expect_bit("irq_o", irq, 1'b1);
  endtask

  // Colour and feed around the line's end X: colour up to X, feed in X + 1 .. X + FEED_TIME.
  int color_last;
  int feed_first;
  int feed_last;
  always @(negedge clk) begin
    if (monitor_on && color === 1'b1) begin
      color_last = edge_count;
    end
    if (monitor_on && feed === 1'b1) begin
      if (feed_first == NO_EDGE) begin
        feed_first = edge_count;
      end
      feed_last = edge_count;
    end
  end

  task automatic stop_drum();
    wb_write(ADDR_COMMAND, 32'(1) << COMMAND_STOP);
    @(negedge clk);
    expect_bit("motor_o after STOP", motor, 1'b0);
    expect_bit("color_o after STOP", color, 1'b0);
    expect_bit("feed_o after STOP", feed, 1'b0);
    if (hammer !== '0) begin
      $display("  hammers %b after STOP", hammer);
      check_errors++;
    end
    drum_on = 1'b0;
  endtask

  initial begin
    edge_count     = 0;
    monitor_on     = 1'b0;
    monitor_errors = 0;
    failed_checks  = 0;
    check_errors   = 0;
    feed_first     = NO_EDGE;
    feed_last      = NO_EDGE;
    color_last     = NO_EDGE;
    for (int col = 0; col < COLUMNS; col++) begin
      pulse_count[col]   = 0;
      pulse_first[col]   = NO_EDGE;
      pulse_length[col]  = 0;
      pulse_running[col] = 0;
    end
    // Everything inside the netlist starts at X; so do the bus lines but CYC and STB.
    rst      = 1'b1;
    wb_cyc   = 1'b0;
    wb_stb   = 1'b0;
    wb_adr   = 'x;
    wb_sel   = 'x;
    wb_we    = 1'bx;
    wb_dat_w = 'x;
    repeat (RESET_CYCLES) begin
      @(posedge clk);
    end
    @(negedge clk);
    if ($isunknown(control_outputs) || $isunknown(wb_dat_r)) begin
      $display("  after %0d reset clocks: outputs unknown", RESET_CYCLES);
      check_errors++;
    end
    if (hammer !== '0 || color !== 1'b0 || feed !== 1'b0 || motor !== 1'b0) begin
      $display("  in reset: hammer=%b color=%b feed=%b motor=%b", hammer, color, feed, motor);
      check_errors++;
    end
    rst = 1'b0;
    monitor_on = 1'b1;
    repeat (IDLE_KNOWN_CYCLES) begin
      @(negedge clk);
    end
    check_errors += monitor_errors;
    report("reset_known");

    wb_adr   = '0;
    wb_sel   = '0;
    wb_we    = 1'b0;
    wb_dat_w = '0;
    program_line();
    report("registers");

    start_refused();
    report("start_refused");

    print_line();
    expect_value("last clock of color_o", color_last, want_line_end);
    expect_value("first clock of feed_o", feed_first, want_line_end + 1);
    expect_value("last clock of feed_o", feed_last, want_line_end + TEST_FEED_TIME);
    report("line");

    stop_drum();
    report("stop");

    repeat (RESET_CYCLES) begin
      @(negedge clk);
    end
    check_errors = monitor_errors;
    report("control_known");
    if (failed_checks == 0) begin
      $display("PASS gls-drum");
      $finish;
    end
    $display("FAIL gls-drum: %0d checks failed", failed_checks);
    $finish;
  end

endmodule
