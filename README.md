# pundit-calc

A replacement logic die for old desk and handheld calculators, in synthesizable
SystemVerilog: a BCD adder/subtractor with digit-level carry lookahead, a micro-programmed
sequencer (256-word store, one instruction per clock, branches on carry, zero and sign with
no bubble), an eight-word register file, a 4x4 keypad scanner, a four-digit seven-segment
display scanner and a 32-bit Wishbone B4 classic host port. Target: ASAP7, 400 MHz.

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

## Test command

    make lint test elab

## Known issues

- Work in progress.
