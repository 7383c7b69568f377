// pdrum_line_if: print side of the line buffer. The sequencer arms the next queued bank,
// releases the printing bank or flushes both at the edge ending the strobe's clock; the
// scheduler reads every entry of the printing bank, which the host cannot change meanwhile.
interface pdrum_line_if #(
    parameter int COLUMNS = pdrum_pkg::COLUMNS_DEFAULT
);
  import pdrum_pkg::*;

  logic                 arm;
  logic                 release_line;
  logic                 flush;
  logic                 pending;
  logic                 next_red;
  logic                 print_red;
  entry_t [COLUMNS-1:0] entries;

  // verilog_format: off  // one modport port per line
  modport lbuf(
      input arm,
      input release_line,
      input flush,
      output pending,
      output next_red,
      output print_red,
      output entries
  );

  modport seq(
      output arm,
      output release_line,
      output flush,
      input pending,
      input next_red,
      input print_red
  );

  modport sched(input entries);

  modport monitor(
      input arm,
      input release_line,
      input flush,
      input pending,
      input next_red,
      input print_red,
      input entries
  );
  // verilog_format: on
endinterface
