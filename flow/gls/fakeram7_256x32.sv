// fakeram7_256x32: simulation model of the ASAP7 platform's 256 x 32 one-port RAM macro for
// gate-level simulation. Same ports and read timing as the macro: a write replaces the word
// and returns its old contents, and the output is undefined after an edge with the RAM off.
// Unknown controls spoil every word they could have written, as the real array would.
module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  localparam int WORDS = 256;

  // Storage only: Icarus starts it at X, so a word that was never written reads X.
  logic [31:0] mem[WORDS];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      // A write that may or may not have happened, or to an unknown word: the platform's
      // own model reports these too, as an X here is a netlist fault, not a RAM one.
      $display("fakeram7_256x32: %0t: ce_in=%b we_in=%b addr_in=%b, contents spoilt", $time, ce_in,
               we_in, addr_in);
      if ($isunknown(addr_in)) begin
        for (int word = 0; word < WORDS; word++) begin
          mem[word] <= 'x;
        end
      end else begin
        mem[addr_in] <= 'x;
      end
    end
    // Read before write: the nonblocking read sees the word as it was before this edge.
    if (ce_in === 1'b1) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
