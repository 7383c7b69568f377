// pdrum_sched: hammer scheduler. At each synchronized timing pulse of a printing line it picks
// the lowest-numbered columns still to print whose character is at that drum position, no
// more than MAX_SIMUL less the timers still busy, and starts their pulse timers.
module pdrum_sched
  import pdrum_pkg::*;
#(
    parameter int COLUMNS = COLUMNS_DEFAULT
) (
    input  logic                              clk_i,
    input  logic                              rst_i,
           pdrum_track_if.sched               track,
           pdrum_seq_if.sched                 seq,
           pdrum_line_if.sched                line,
           pdrum_cfg_if.sched                 cfg,
    output logic                [COLUMNS-1:0] hammer_o
);

  // Counts of columns fit the MAX_SIMUL field, so the cap compares without widening.
  localparam int COUNT_W = MAX_SIMUL_W;
  localparam int LEVELS = (COLUMNS > 1) ? $clog2(COLUMNS) : 1;
  localparam logic [COLUMNS-1:0] NO_COLUMNS = '0;
  localparam logic [COUNT_W-1:0] COUNT_ZERO = '0;

  logic               pick_q;
  logic [COLUMNS-1:0] pos_hit_q;
  logic [COLUMNS-1:0] todo_q;
  logic [COLUMNS-1:0] match;
  logic [COLUMNS-1:0] sel;
  logic [COLUMNS-1:0] busy;
  logic [COUNT_W-1:0] busy_count;
  logic [COUNT_W-1:0] room;
  logic [COUNT_W-1:0] prefix     [LEVELS+1][COLUMNS];
  logic               pick_open;

  // The position compare runs a clock early, on tp_pos, and is held for the pick clock. A
  // pick clock is in PRINT, so the clock before it was ARMED or PRINT: no bank is armed in
  // either and the PRINTING bank's entries are not writable, so the compare still holds.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pick_q    <= 1'b0;
      pos_hit_q <= NO_COLUMNS;
    end else begin
      pick_q <= track.tp_event;
      for (int col = 0; col < COLUMNS; col++) begin
        pos_hit_q[col] <= line.entries[col].pos == track.tp_pos;
      end
    end
  end

  assign match = todo_q & pos_hit_q;

  // Timers busy in the pick clock, those of earlier pulses included, take from the cap. They
  // never outnumber MAX_SIMUL, which is fixed for a run; the floor at 0 only guards that.
  always_comb begin
    busy_count = COUNT_ZERO;
    for (int col = 0; col < COLUMNS; col++) begin
      busy_count = busy_count + COUNT_W'(busy[col]);
    end
  end

  assign room = (cfg.max_simul > busy_count) ? cfg.max_simul - busy_count : COUNT_ZERO;

  // Inclusive prefix count of the matching columns (Sklansky tree, log2 COLUMNS adder levels):
  // a matching column is picked while the matches up to and including it fit the room.
  always_comb begin
    for (int col = 0; col < COLUMNS; col++) begin
      prefix[0][col] = COUNT_W'(match[col]);
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int col = 0; col < COLUMNS; col++) begin
        if (col[level]) begin
          prefix[level+1][col] = prefix[level][col] + prefix[level][((col>>level)<<level)-1];
        end else begin
          prefix[level+1][col] = prefix[level][col];
        end
      end
    end
  end

  assign pick_open = pick_q & seq.printing & ~seq.line_abort;

  always_comb begin
    for (int col = 0; col < COLUMNS; col++) begin
      sel[col] = pick_open & match[col] & (prefix[LEVELS][col] <= room);
    end
  end

  // Columns still to print: loaded from the printing bank when the line starts, each leaves
  // when its timer starts.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      todo_q <= NO_COLUMNS;
    end else if (seq.line_abort) begin
      todo_q <= NO_COLUMNS;
    end else if (seq.line_start) begin
      for (int col = 0; col < COLUMNS; col++) begin
        todo_q[col] <= line.entries[col].print;
      end
    end else begin
      todo_q <= todo_q & ~sel;
    end
  end

  for (genvar col = 0; col < COLUMNS; col++) begin : g_timer
    pdrum_pulse_timer u_timer (
        .clk_i    (clk_i),
        .rst_i    (rst_i),
        .start_i  (sel[col]),
        .clear_i  (seq.line_abort),
        .delay_i  (cfg.delay),
        .on_time_i(cfg.on_time),
        .busy_o   (busy[col]),
        .hammer_o (hammer_o[col])
    );
  end

  assign seq.idle = (todo_q == NO_COLUMNS) & (busy == NO_COLUMNS);

endmodule
