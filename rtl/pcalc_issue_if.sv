// pcalc_issue_if: decode (D) to execute (X) between the sequencer and the execute unit:
// operand indices and checks in D, the issue strobe and decoded fields, and flags as seen.
interface pcalc_issue_if;
  import pcalc_pkg::*;

  // D stage, sequencer to execute unit: the instruction now in D.
  logic                 d_valid;
  logic [REG_IDX_W-1:0] d_rd;
  logic [REG_IDX_W-1:0] d_rs;
  // D stage, execute unit to sequencer: as the D instruction sees its operands after
  // forwarding from X. A bad flag is set only for a value read from the register file.
  logic                 d_rd_bad;
  logic                 d_rs_bad;
  logic [  DIGIT_W-1:0] d_rs_digit0;
  logic [  DIGIT_W-1:0] d_rs_digit1;
  // Flags as the D instruction sees them (X result forwarded), and N of the X instruction.
  logic                 flag_c_seen;
  logic                 flag_z_seen;
  logic                 flag_n_seen;
  logic                 x_negative;
  // Issue: the D instruction enters X at this edge, with its decoded fields.
  logic                 issue;
  op_e                  op;
  logic [  DIGIT_W-1:0] imm;
  logic [  DIGIT_W-1:0] dc;
  // Committed flags, relayed to the CSR.
  logic                 flag_c;
  logic                 flag_z;
  logic                 flag_n;

  modport seq(
      output d_valid,
      output d_rd,
      output d_rs,
      input d_rd_bad,
      input d_rs_bad,
      input d_rs_digit0,
      input d_rs_digit1,
      input flag_c_seen,
      input flag_z_seen,
      input flag_n_seen,
      input x_negative,
      output issue,
      output op,
      output imm,
      output dc,
      input flag_c,
      input flag_z,
      input flag_n
  );

  modport exec(
      input d_valid,
      input d_rd,
      input d_rs,
      output d_rd_bad,
      output d_rs_bad,
      output d_rs_digit0,
      output d_rs_digit1,
      output flag_c_seen,
      output flag_z_seen,
      output flag_n_seen,
      output x_negative,
      input issue,
      input op,
      input imm,
      input dc,
      output flag_c,
      output flag_z,
      output flag_n
  );

  modport monitor(
      input d_valid,
      input d_rd,
      input d_rs,
      input d_rd_bad,
      input d_rs_bad,
      input d_rs_digit0,
      input d_rs_digit1,
      input flag_c_seen,
      input flag_z_seen,
      input flag_n_seen,
      input x_negative,
      input issue,
      input op,
      input imm,
      input dc,
      input flag_c,
      input flag_z,
      input flag_n
  );
endinterface
