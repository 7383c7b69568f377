// pdrum_bank_if: host side of the line buffer. The register unit writes an entry or a line's
// colour and queues a bank at the edge ending the request clock; the line buffer answers with
// the addressed entry and every bank's role, combinationally, for reads and refusal rules.
interface pdrum_bank_if;
  import pdrum_pkg::*;

  logic        [BANK_IDX_W-1:0] bank;
  logic        [ COL_IDX_W-1:0] idx;
  logic                         entry_we;
  entry_t                       wentry;
  logic                         attr_we;
  logic                         wred;
  logic                         queue_we;
  entry_t                       rentry;
  logic        [ NUM_BANKS-1:0] red;
  bank_state_e [ NUM_BANKS-1:0] state;
  logic        [BANK_IDX_W-1:0] next_bank;
  logic        [ NUM_BANKS-1:0] bad;

  // verilog_format: off  // one modport port per line
  modport regs(
      output bank,
      output idx,
      output entry_we,
      output wentry,
      output attr_we,
      output wred,
      output queue_we,
      input rentry,
      input red,
      input state,
      input next_bank,
      input bad
  );

  modport lbuf(
      input bank,
      input idx,
      input entry_we,
      input wentry,
      input attr_we,
      input wred,
      input queue_we,
      output rentry,
      output red,
      output state,
      output next_bank,
      output bad
  );

  modport monitor(
      input bank,
      input idx,
      input entry_we,
      input wentry,
      input attr_we,
      input wred,
      input queue_we,
      input rentry,
      input red,
      input state,
      input next_bank,
      input bad
  );
  // verilog_format: on
endinterface
