// pvfd_bank_if: host side of the display memory. The register unit writes the back bank and
// reads either bank at idx (read data combinational); swap exchanges the banks at the edge
// that ends the clock in which it is high.
interface pvfd_bank_if;
  import pvfd_pkg::*;

  logic                    we;
  logic   [GRID_IDX_W-1:0] idx;
  entry_t                  wentry;
  logic                    swap;
  entry_t                  back_rentry;
  entry_t                  front_rentry;
  logic                    front_sel;

  // verilog_format: off  // one modport port per line
  modport regs(
      output we,
      output idx,
      output wentry,
      output swap,
      input back_rentry,
      input front_rentry,
      input front_sel
  );

  modport dmem(
      input we,
      input idx,
      input wentry,
      input swap,
      output back_rentry,
      output front_rentry,
      output front_sel
  );

  modport monitor(
      input we,
      input idx,
      input wentry,
      input swap,
      input back_rentry,
      input front_rentry,
      input front_sel
  );
  // verilog_format: on
endinterface
