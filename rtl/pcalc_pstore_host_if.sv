// pcalc_pstore_host_if: host port of the program store, used only while the sequencer is
// halted. Read data is on rdata during the clock after the request.
interface pcalc_pstore_host_if;
  import pcalc_pkg::*;

  logic               req;
  logic               we;
  logic [   PC_W-1:0] addr;
  logic [INSTR_W-1:0] wdata;
  logic [INSTR_W-1:0] rdata;

  // verilog_format: off  // one modport port per line
  modport host(
      output req,
      output we,
      output addr,
      output wdata,
      input rdata
  );

  modport store(
      input req,
      input we,
      input addr,
      input wdata,
      output rdata
  );

  modport monitor(
      input req,
      input we,
      input addr,
      input wdata,
      input rdata
  );
  // verilog_format: on
endinterface
