// pcalc_ram_256x32: 256 x 32 synchronous one-port RAM wrapper for the program store. With
// PCALC_ASAP7_MACROS defined it is the ASAP7 platform macro fakeram7_256x32; otherwise a
// behavioural array with the macro's read timing, for simulation and elaboration.
module pcalc_ram_256x32 (
    input  logic        clk_i,
    input  logic        en_i,
    input  logic        we_i,
    input  logic [ 7:0] addr_i,
    input  logic [31:0] wdata_i,
    output logic [31:0] rdata_o
);

`ifdef PCALC_ASAP7_MACROS

  fakeram7_256x32 u_macro (
      .clk    (clk_i),
      .ce_in  (en_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
  );

`else

  localparam int WORDS = 256;

  // Storage only: a RAM has no reset, and nothing may assume its power-up contents.
  logic [31:0] mem[WORDS];

  // Matches the macro: read-before-write (a write returns the word's old contents), and
  // the output is undefined, not held, in a clock after a disabled edge. Driving X there
  // lets a simulation with random X values catch any reader that relies on a held word.
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end
      rdata_o <= mem[addr_i];
    end else begin
      rdata_o <= 'x;
    end
  end

`endif

endmodule
