// pvfd_cfg_if: scan configuration from the register unit to the scanner and the decoder, and
// the scanner's frame events back. The timing fields are the active copies, loaded from the
// registers at each frame boundary; scan_en acts at once.
interface pvfd_cfg_if;
  import pvfd_pkg::*;

  logic                   scan_en;
  logic [ PRESCALE_W-1:0] prescale;
  logic [ SLOT_LEN_W-1:0] slot_len;
  logic [BLANK_LEN_W-1:0] blank_len;
  logic [   BRIGHT_W-1:0] on_len;
  logic                   lzb_en;
  logic                   boundary;
  logic                   frame_start;
  logic                   scanning;
  logic [ GRID_IDX_W-1:0] grid_idx;

  // verilog_format: off  // one modport port per line
  modport regs(
      output scan_en,
      output prescale,
      output slot_len,
      output blank_len,
      output on_len,
      output lzb_en,
      input boundary,
      input frame_start,
      input scanning,
      input grid_idx
  );

  modport scan(
      input scan_en,
      input prescale,
      input slot_len,
      input blank_len,
      input on_len,
      output boundary,
      output frame_start,
      output scanning,
      output grid_idx
  );

  modport decode(input lzb_en);

  modport monitor(
      input scan_en,
      input prescale,
      input slot_len,
      input blank_len,
      input on_len,
      input lzb_en,
      input boundary,
      input frame_start,
      input scanning,
      input grid_idx
  );
  // verilog_format: on
endinterface
