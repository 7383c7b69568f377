// pcalc_rf_if: sequencer ports of the register file: two combinational reads for the decode
// stage and two writes from the execute stage (a double shift writes a pair).
interface pcalc_rf_if #(
    parameter int DIGITS = 12
);
  import pcalc_pkg::*;

  logic [REG_IDX_W-1:0] rd_idx_a;
  logic [ 4*DIGITS-1:0] rd_data_a;
  logic [REG_IDX_W-1:0] rd_idx_b;
  logic [ 4*DIGITS-1:0] rd_data_b;
  logic                 we_a;
  logic [REG_IDX_W-1:0] wr_idx_a;
  logic [ 4*DIGITS-1:0] wr_data_a;
  logic                 we_b;
  logic [REG_IDX_W-1:0] wr_idx_b;
  logic [ 4*DIGITS-1:0] wr_data_b;

  modport exec(
      output rd_idx_a,
      input rd_data_a,
      output rd_idx_b,
      input rd_data_b,
      output we_a,
      output wr_idx_a,
      output wr_data_a,
      output we_b,
      output wr_idx_b,
      output wr_data_b
  );

  modport regfile(
      input rd_idx_a,
      output rd_data_a,
      input rd_idx_b,
      output rd_data_b,
      input we_a,
      input wr_idx_a,
      input wr_data_a,
      input we_b,
      input wr_idx_b,
      input wr_data_b
  );

  modport monitor(
      input rd_idx_a,
      input rd_data_a,
      input rd_idx_b,
      input rd_data_b,
      input we_a,
      input wr_idx_a,
      input wr_data_a,
      input we_b,
      input wr_idx_b,
      input wr_data_b
  );
endinterface
