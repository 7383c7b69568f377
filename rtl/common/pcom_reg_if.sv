// pcom_reg_if: request from pcom_wb_front to a companion block's register unit. req is high
// for the one clock in which a strobe is accepted; the register unit answers refuse and
// rdata in that same clock and makes its side effect at the accepting edge, only if not refused.
interface pcom_reg_if;
  localparam int DATA_W = 32;
  localparam int BYTE_W = 8;
  localparam int SEL_W = DATA_W / BYTE_W;
  localparam int ADR_MSB = 11;
  localparam int ADR_LSB = 2;

  logic                   req;
  logic [ADR_MSB:ADR_LSB] adr;
  logic                   we;
  logic [      SEL_W-1:0] sel;
  logic [     DATA_W-1:0] wdata;
  logic                   refuse;
  logic [     DATA_W-1:0] rdata;

  // verilog_format: off  // one modport port per line
  modport front(
      output req,
      output adr,
      output we,
      output sel,
      output wdata,
      input refuse,
      input rdata
  );

  modport regs(
      input req,
      input adr,
      input we,
      input sel,
      input wdata,
      output refuse,
      output rdata
  );

  modport monitor(
      input req,
      input adr,
      input we,
      input sel,
      input wdata,
      input refuse,
      input rdata
  );
  // verilog_format: on
endinterface
