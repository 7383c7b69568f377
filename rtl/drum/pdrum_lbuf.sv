// pdrum_lbuf: the line-buffer wrapper. Two banks of COLUMNS entries and one RED bit each, in
// flops, with each bank's role (FREE, QUEUED, PRINTING), the bank armed next and the printing
// bank. The host side writes FREE banks only; the print side reads the printing bank whole.
module pdrum_lbuf
  import pdrum_pkg::*;
#(
    parameter int COLUMNS = COLUMNS_DEFAULT
) (
    input logic              clk_i,
    input logic              rst_i,
          pdrum_bank_if.lbuf bank,
          pdrum_line_if.lbuf line,
          pdrum_cfg_if.lbuf  cfg
);

  localparam logic [BANK_IDX_W:0] QUEUED_NONE = '0;
  localparam logic [BANK_IDX_W:0] QUEUED_ONE = (BANK_IDX_W + 1)'(1);

  entry_t      [   COLUMNS-1:0] entries_q    [NUM_BANKS];
  logic        [ NUM_BANKS-1:0] red_q;
  bank_state_e [ NUM_BANKS-1:0] state_q;
  bank_state_e [ NUM_BANKS-1:0] state_next;
  logic        [ NUM_BANKS-1:0] queued_next;
  logic        [ NUM_BANKS-1:0] queued_now;
  logic        [ NUM_BANKS-1:0] bad;
  logic        [BANK_IDX_W-1:0] only_queued;
  logic        [  BANK_IDX_W:0] queued_total;
  logic        [BANK_IDX_W-1:0] next_q;
  logic        [BANK_IDX_W-1:0] print_q;
  entry_t                       rentry;

  // Entries and colour: written by the host side only; the register unit refuses writes to a
  // bank that is not FREE, so the printing bank holds still.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      for (int bank_idx = 0; bank_idx < NUM_BANKS; bank_idx++) begin
        for (int col = 0; col < COLUMNS; col++) begin
          entries_q[bank_idx][col] <= ENTRY_RESET;
        end
      end
      red_q <= {NUM_BANKS{ATTR_RED_RESET}};
    end else begin
      if (bank.entry_we) begin
        for (int col = 0; col < COLUMNS; col++) begin
          if (COL_IDX_W'(col) == bank.idx) begin
            entries_q[bank.bank][col] <= bank.wentry;
          end
        end
      end
      if (bank.attr_we) begin
        red_q[bank.bank] <= bank.wred;
      end
    end
  end

  // Bank roles. A flush (the sequencer stops) wins; an arm and a queue may share an edge, as
  // they name different banks, and so may a release and a queue.
  always_comb begin
    state_next = state_q;
    if (line.flush) begin
      for (int bank_idx = 0; bank_idx < NUM_BANKS; bank_idx++) begin
        state_next[bank_idx] = BANK_FREE;
      end
    end else begin
      if (line.release_line) begin
        state_next[print_q] = BANK_FREE;
      end
      if (line.arm) begin
        state_next[next_q] = BANK_PRINTING;
      end
      if (bank.queue_we) begin
        state_next[bank.bank] = BANK_QUEUED;
      end
    end
    only_queued  = next_q;
    queued_total = QUEUED_NONE;
    for (int bank_idx = 0; bank_idx < NUM_BANKS; bank_idx++) begin
      queued_next[bank_idx] = state_next[bank_idx] == BANK_QUEUED;
      queued_now[bank_idx]  = state_q[bank_idx] == BANK_QUEUED;
      if (queued_next[bank_idx]) begin
        only_queued  = BANK_IDX_W'(bank_idx);
        queued_total = queued_total + 1'b1;
      end
    end
  end

  // NEXT follows the only QUEUED bank after each edge and holds otherwise, so two queued
  // lines print in the order queued.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      for (int bank_idx = 0; bank_idx < NUM_BANKS; bank_idx++) begin
        state_q[bank_idx] <= BANK_FREE;
      end
      next_q  <= NEXT_BANK_RESET;
      print_q <= PRINT_BANK_RESET;
    end else begin
      state_q <= state_next;
      if (queued_total == QUEUED_ONE) begin
        next_q <= only_queued;
      end
      if (line.arm) begin
        print_q <= next_q;
      end
    end
  end

  // A bank that names a position the drum does not have cannot be queued.
  always_comb begin
    for (int bank_idx = 0; bank_idx < NUM_BANKS; bank_idx++) begin
      bad[bank_idx] = 1'b0;
      for (int col = 0; col < COLUMNS; col++) begin
        if (entries_q[bank_idx][col].print
            && {1'b0, entries_q[bank_idx][col].pos} >= cfg.positions) begin
          bad[bank_idx] = 1'b1;
        end
      end
    end
  end

  // Read port: columns beyond COLUMNS are unmapped, so they read as the reset entry.
  always_comb begin
    rentry = ENTRY_RESET;
    for (int col = 0; col < COLUMNS; col++) begin
      if (COL_IDX_W'(col) == bank.idx) begin
        rentry = entries_q[bank.bank][col];
      end
    end
  end

  assign bank.rentry = rentry;
  assign bank.red = red_q;
  assign bank.state = state_q;
  assign bank.next_bank = next_q;
  assign bank.bad = bad;

  assign line.pending = |queued_now;
  assign line.next_red = red_q[next_q];
  assign line.print_red = red_q[print_q];
  assign line.entries = entries_q[print_q];

endmodule
