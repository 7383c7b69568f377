// pvfd_dmem: display-memory wrapper. Two banks of GRIDS entries in flops and the front-bank
// select; the host writes and reads the back bank at idx and reads the front bank at idx, and
// the decoder sees every front entry. A swap only flips the select, so no entry moves.
module pvfd_dmem
  import pvfd_pkg::*;
#(
    parameter int GRIDS = GRIDS_DEFAULT
) (
    input logic              clk_i,
    input logic              rst_i,
          pvfd_bank_if.dmem  bank,
          pvfd_front_if.dmem front
);

  localparam int BANKS = 2;

  entry_t [BANKS-1:0][GRIDS-1:0] banks_q;
  logic                          front_sel_q;
  logic                          back_sel;

  assign back_sel = ~front_sel_q;

  // The register unit only writes an index below GRIDS; the compare per entry keeps any other
  // index from reaching an entry at every GRIDS.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      banks_q <= {(BANKS * GRIDS) {ENTRY_RESET}};
    end else begin
      for (int k = 0; k < GRIDS; k++) begin
        if (bank.we && (bank.idx == GRID_IDX_W'(k))) begin
          banks_q[back_sel][k] <= bank.wentry;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      front_sel_q <= FRONT_RESET;
    end else if (bank.swap) begin
      front_sel_q <= back_sel;
    end
  end

  // Host reads at idx; an index at or above GRIDS reads the reset entry (the register unit
  // refuses those addresses, so the value is never returned).
  always_comb begin
    bank.back_rentry  = ENTRY_RESET;
    bank.front_rentry = ENTRY_RESET;
    for (int k = 0; k < GRIDS; k++) begin
      if (bank.idx == GRID_IDX_W'(k)) begin
        bank.back_rentry  = banks_q[back_sel][k];
        bank.front_rentry = banks_q[front_sel_q][k];
      end
    end
  end

  assign bank.front_sel = front_sel_q;
  assign front.entries  = banks_q[front_sel_q];

endmodule
