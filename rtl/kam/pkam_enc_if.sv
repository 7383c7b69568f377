// pkam_enc_if: the SEC-DED encoder's input data and its codeword, combinational. The
// controller chooses the data (a host commit, zero or the signature) and writes the codeword.
interface pkam_enc_if;
  import pkam_pkg::*;

  data_t data;
  code_t code;

  // verilog_format: off  // one modport port per line
  modport ctrl(
      output data,
      input code
  );

  modport enc(
      input data,
      output code
  );

  modport monitor(
      input data,
      input code
  );
  // verilog_format: on
endinterface
