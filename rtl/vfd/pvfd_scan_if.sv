// pvfd_scan_if: slot timing from the scanner to the decoder and the anode unit, and the
// decoded pattern of the slot's grid. pattern_load is high in the first clock of each slot's
// blanking; lit_next says the slot's grid and its anodes are on in the next clock.
interface pvfd_scan_if;
  import pvfd_pkg::*;

  logic [GRID_IDX_W-1:0] grid_idx;
  logic                  pattern_load;
  logic                  lit_next;
  logic [   ANODE_W-1:0] pattern;

  // verilog_format: off  // one modport port per line
  modport scan(
      output grid_idx,
      output pattern_load,
      output lit_next
  );

  modport decode(
      input grid_idx,
      output pattern
  );

  modport anode(
      input pattern_load,
      input lit_next,
      input pattern
  );

  modport monitor(
      input grid_idx,
      input pattern_load,
      input lit_next,
      input pattern
  );
  // verilog_format: on
endinterface
