// pkam_code_checker: every storage write of pundit_kam is a codeword of the Hsiao (72,64)
// code (a host commit after taking off its injection mask), and the decoder's verdict
// matches its syndrome; the H columns are rebuilt here from the chapter's construction rule.
module pkam_code_checker (
    input logic                 clk_i,
    input logic                 reset_i,
          pkam_store_if.monitor store,
          pkam_host_if.monitor  host,
          pkam_dec_if.monitor   dec
);
  import pkam_pkg::*;

  localparam int WEIGHT5_ROWS = 5;

  typedef logic [CODE_W-1:0][CHECK_W-1:0] columns_t;

  // Data columns: the three-row sets in lexicographic order, then the five-row runs mod 8;
  // check bit j has the single row j.
  function automatic columns_t build_columns();
    columns_t columns;
    int index;
    columns = '0;
    index   = 0;
    for (int a = 0; a < CHECK_W; a++) begin
      for (int b = a + 1; b < CHECK_W; b++) begin
        for (int c = b + 1; c < CHECK_W; c++) begin
          columns[index][a] = 1'b1;
          columns[index][b] = 1'b1;
          columns[index][c] = 1'b1;
          index++;
        end
      end
    end
    for (int i = 0; index < DATA_W; i++) begin
      for (int r = 0; r < WEIGHT5_ROWS; r++) begin
        columns[index][(i+r)%CHECK_W] = 1'b1;
      end
      index++;
    end
    for (int j = 0; j < CHECK_W; j++) begin
      columns[DATA_W+j][j] = 1'b1;
    end
    return columns;
  endfunction

  localparam columns_t COLUMNS = build_columns();

  function automatic check_t syndrome_of(input code_t code);
    check_t syndrome;
    syndrome = '0;
    for (int b = 0; b < CODE_W; b++) begin
      if (code[b]) begin
        syndrome = syndrome ^ COLUMNS[b];
      end
    end
    return syndrome;
  endfunction

  function automatic logic is_column(input check_t syndrome);
    logic found;
    found = 1'b0;
    for (int b = 0; b < CODE_W; b++) begin
      if (COLUMNS[b] == syndrome) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  code_t  written;
  check_t read_syndrome;

  // A commit's codeword carries its injection mask; every other write carries none.
  assign written       = store.wr_code ^ (host.commit ? host.inject_mask : '0);
  assign read_syndrome = syndrome_of(store.rd_code);

  a_written_word_is_codeword :
  assert property (@(posedge clk_i) disable iff (reset_i) store.we |-> syndrome_of(written) == '0)
  else $error("storage write of a non-codeword %h to entry %0d", store.wr_code, store.wr_idx);

  a_commit_is_encoded_data :
  assert property (@(posedge clk_i) disable iff (reset_i)
      host.commit |-> written.data == host.commit_data);

  a_syndrome_matches :
  assert property (@(posedge clk_i) disable iff (reset_i) dec.syndrome == read_syndrome);

  a_single_uncorr_exclusive :
  assert property (@(posedge clk_i) disable iff (reset_i) !(dec.single && dec.uncorr));

  a_verdict_single :
  assert property (@(posedge clk_i) disable iff (reset_i)
      dec.single == (read_syndrome != '0 && is_column(
      read_syndrome
  )));

  a_verdict_uncorr :
  assert property (@(posedge clk_i) disable iff (reset_i)
      dec.uncorr == (read_syndrome != '0 && !is_column(
      read_syndrome
  )));

  a_corrected_is_codeword :
  assert property (@(posedge clk_i) disable iff (reset_i) !dec.uncorr |-> syndrome_of(
      dec.code
  ) == '0 && dec.data == dec.code.data);

endmodule
