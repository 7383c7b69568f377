// pkam_store: the keep-alive storage wrapper, WORDS+1 codewords of 72 bits in flops, one
// combinational read port and one write port. The contents must outlive every reset, so the
// flops have none; a retention macro on the backup rail would replace them behind this port.
// The array keeps the name `entries` and is public to the C++ test bench for fault planting.
module pkam_store
  import pkam_pkg::*;
#(
    parameter int WORDS = WORDS_DEFAULT
) (
    input logic               clk_i,
    input logic               rst_i,
          pkam_store_if.store store_port
);

  localparam int ENTRIES = WORDS + 1;
  localparam int LAST_ENTRY = WORDS;
  // Index bits the array itself needs; the interface index is wider to fit WORDS = 64.
  localparam int SEL_W = $clog2(ENTRIES);

  // Entry k is entries[k]: a packed array, so synthesis keeps it as plain flops rather than
  // inferring a memory, and the bench sees entry k at bits 72k+71 .. 72k.
  code_t [ENTRIES-1:0] entries  /*verilator public_flat_rw*/;

  logic read_in_range;
  logic write_in_range;

  assign read_in_range = store_port.rd_idx <= ENTRY_IDX_W'(LAST_ENTRY);
  assign write_in_range = store_port.wr_idx <= ENTRY_IDX_W'(LAST_ENTRY);

  // An index above WORDS reads as the all-zero word rather than wrapping onto an entry.
  assign store_port.rd_code = read_in_range ? entries[store_port.rd_idx[SEL_W-1:0]] : ZERO_CODE;

  // A reset edge never writes: both resets leave the backup-rail contents as they are,
  // whatever the write port shows while the controller's state is being reset.
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (store_port.we && write_in_range && !rst_i &&
          store_port.wr_idx[SEL_W-1:0] == SEL_W'(entry)) begin
        entries[entry] <= store_port.wr_code;
      end
    end
  end

endmodule
