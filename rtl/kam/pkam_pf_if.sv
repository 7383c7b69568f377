// pkam_pf_if: the power-fail monitor's synchronized warning and its events. pf_rise sets the
// POWER_FAIL cause and lock_set locks the storage, each at the edge that ends the clock in
// which it is high; the grace time comes from the register unit.
interface pkam_pf_if;
  import pkam_pkg::*;

  logic [GRACE_W-1:0] grace;
  logic               pf_level;
  logic               pf_rise;
  logic               warned;
  logic               lock_set;

  // verilog_format: off  // one modport port per line
  modport pfmon(
      input grace,
      output pf_level,
      output pf_rise,
      output warned,
      output lock_set
  );

  modport regs(
      output grace,
      input pf_level,
      input pf_rise,
      input warned,
      input lock_set
  );

  modport ctrl(
      input lock_set
  );

  modport monitor(
      input grace,
      input pf_level,
      input pf_rise,
      input warned,
      input lock_set
  );
  // verilog_format: on
endinterface
