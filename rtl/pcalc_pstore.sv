// pcalc_pstore: the 256-word program store. The sequencer's fetch port and the host port
// share one single-port RAM; the host port wins when it requests.
module pcalc_pstore
  import pcalc_pkg::*;
(
    input logic                      clk_i,
          pcalc_fetch_if.store       fetch,
          pcalc_pstore_host_if.store host
);

  // The RAM wrapper is a fixed 256 x 32 part; the package geometry must agree with it.
  if (PSTORE_WORDS != 256 || INSTR_W != 32 || PC_W != 8) begin : g_geometry_check
    $fatal(1, "program store geometry does not match the 256 x 32 RAM wrapper");
  end

  logic               ram_en;
  logic               ram_we;
  logic [   PC_W-1:0] ram_addr;
  logic [INSTR_W-1:0] ram_rdata;

  // The slave requests only while the sequencer is halted and not fetching, so the two
  // never meet and the choice of priority costs nothing.
  assign ram_en   = host.req | fetch.en;
  assign ram_we   = host.req & host.we;
  assign ram_addr = host.req ? host.addr : fetch.addr;

  pcalc_ram_256x32 u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(host.wdata),
      .rdata_o(ram_rdata)
  );

  // The RAM output is the instruction register; both readers see it in the next clock.
  assign fetch.instr = ram_rdata;
  assign host.rdata  = ram_rdata;

endmodule
