// pvfd_fil_if: filament settings from the register unit to the filament driver. half and
// dead are the register copies; the driver takes them at the start of each period.
interface pvfd_fil_if;
  import pvfd_pkg::*;

  logic                  en;
  logic [FIL_HALF_W-1:0] half;
  logic [FIL_DEAD_W-1:0] dead;
  logic                  running;

  // verilog_format: off  // one modport port per line
  modport regs(
      output en,
      output half,
      output dead,
      input running
  );

  modport fil(
      input en,
      input half,
      input dead,
      output running
  );

  modport monitor(
      input en,
      input half,
      input dead,
      input running
  );
  // verilog_format: on
endinterface
