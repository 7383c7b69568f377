// pvfd_front_if: every entry of the front bank, entries[k] for grid k, from the display
// memory to the character decoder. It changes only at a bank swap, so it is constant for a frame.
interface pvfd_front_if #(
    parameter int GRIDS = pvfd_pkg::GRIDS_DEFAULT
);
  import pvfd_pkg::*;

  entry_t [GRIDS-1:0] entries;

  modport dmem(output entries);

  modport decode(input entries);

  modport monitor(input entries);
endinterface
