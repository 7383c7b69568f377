// pvfd_anode: the anode pattern register and the anode_o flops. The pattern loads once per
// slot, in the first clock of its blanking, so the anodes never change while a grid is on;
// anode_o shows it exactly in the clocks in which the slot's grid is on.
module pvfd_anode
  import pvfd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_i,
           pvfd_scan_if.anode               scan,
    output logic              [ANODE_W-1:0] anode_o
);

  localparam logic [ANODE_W-1:0] ANODES_OFF = '0;

  logic [ANODE_W-1:0] pattern_q;
  logic [ANODE_W-1:0] anode_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pattern_q <= ANODES_OFF;
    end else if (scan.pattern_load) begin
      pattern_q <= scan.pattern;
    end
  end

  // The load clock is blanking and never precedes a lit clock (the blanking is at least two
  // clocks), so the register already holds the pattern anode_o is to show.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      anode_q <= ANODES_OFF;
    end else if (scan.lit_next) begin
      anode_q <= pattern_q;
    end else begin
      anode_q <= ANODES_OFF;
    end
  end

  assign anode_o = anode_q;

endmodule
