// pcalc_rf_host_if: host port of the register file. half selects digits 7..0 (0) or 15..8 (1);
// rdata is combinational from reg_idx and half; a write lands at the clock edge.
interface pcalc_rf_host_if;
  import pcalc_pkg::*;

  logic [REG_IDX_W-1:0] reg_idx;
  logic                 half;
  logic                 we;
  logic [          3:0] byte_en;
  logic [   HOST_W-1:0] wdata;
  logic [   HOST_W-1:0] rdata;

  // verilog_format: off  // one modport port per line
  modport host(
      output reg_idx,
      output half,
      output we,
      output byte_en,
      output wdata,
      input rdata
  );

  modport regfile(
      input reg_idx,
      input half,
      input we,
      input byte_en,
      input wdata,
      output rdata
  );

  modport monitor(
      input reg_idx,
      input half,
      input we,
      input byte_en,
      input wdata,
      input rdata
  );
  // verilog_format: on
endinterface
