// pdrum_sensor_if: one drum sensor (timing or reset pulse) after the synchronizer and the glitch
// filter. The register unit sets the filter width and reads the filtered level for STATUS; rise
// is high for the one clock in which the filtered level is first 1, and goes to the tracker.
interface pdrum_sensor_if;
  import pdrum_pkg::*;

  logic [FILTER_W-1:0] width;
  logic                level;
  logic                rise;

  // verilog_format: off  // one modport port per line
  modport sensor(
      input width,
      output level,
      output rise
  );

  modport regs(
      output width,
      input level
  );

  modport track(input rise);

  modport monitor(
      input width,
      input level,
      input rise
  );
  // verilog_format: on
endinterface
