pundit_boot: SPI flash boot loader and flash controller
=======================================================

``pundit_boot`` lets the die run with no host processor. At reset release, with the
boot-enable strap set, it reads a boot image from a serial NOR flash on the adapter board
in one continuous read, checks it and writes its records, as a 32-bit Wishbone B4 classic
master, into the family's slaves (pundit_calc's program store, registers and CSR, or
pundit_kam's and pundit_vfd's windows). It writes the image's launch word (for example
pundit_calc's START) only after the image's CRC-32 matched, then releases the bus and
raises ``boot_done_o``. After the boot it is the board's flash controller: a Wishbone
slave gives the host its status and the flash commands a field update needs. It is a
companion block of pundit_calc and follows the family's conventions (see *Companion
blocks: shared conventions and cells*); its files are under ``rtl/boot/``, listed in
``rtl/boot/files.f``, and the package ``pboot_pkg`` holds every constant named here.

This chapter came before the RTL; the RTL follows it to the clock (see `Status`_).

Board view
----------

::

        adapter board                              die
   ┌──────────────────────┐                ┌──────────────────────────────────────────┐
   │ serial NOR flash     │◄─ spi_cs_n_o ──┤ pundit_boot                              │
   │                      │◄─ spi_sck_o ───┤   Wishbone master ──► the family's slaves│
   │ IO0 .. IO3           │◄──► pads ◄────►┤   spi_dq_o, spi_dq_oe_o, spi_dq_i        │
   │ (IO2 = WP#,          │                │   Wishbone slave ◄── the host, if any    │
   │  IO3 = HOLD#)        │  straps ──────►┤   strap_boot_i, strap_quad_i             │
   └──────────────────────┘                └──────────────────────────────────────────┘
     pull-ups on IO1 .. IO3

The pads (output drivers with enables, input buffers) are outside the block, as are the
board's pull-ups. When the board has a host it shares the family's slaves with the boot
master through the board's own arbiter; ``boot_busy_o`` says when the boot master may
drive the bus.

Block diagram
-------------

::

   strap_boot_i, strap_quad_i ─► pcalc_sync2 ─┐
                                              ▼
   Wishbone ──► pcom_wb_front ─reg_if─► pboot_regs ◄─boot_if─► pboot_seq ──wbm_if──► pboot_wbm ──► wbm_*
   slave          (family)              │ CSRs, refusal,        │ image parse,           one transfer,
                                        │ causes, irq_o         │ limits, retries,       ACK time-out
                                        │ cfg_if (all units)    │ launch hold-back
                                        │ cmd_if                │ crc_if ──► pboot_crc (one word per clock)
                                        ▼                       │ frame_if, word_if (boot side)
                                    pboot_cmd ──frame_if,───►  pboot_mux ◄───────┘
                                    │ commands,  word_if        │ frame_if, word_if (engine side)
                                    │ busy poll                 ▼
                                    │ buf_if           pboot_spi ──sample_if──► pboot_asm ── word_if
                                    ▼                  │ SCK, CS, IO out,       │ pcalc_sync2 on
                                pboot_buf              │ sample delay line,     │ spi_dq_i, shift,
                                64 x 32 flops          │ word credit            │ word register
                                                       ▼                        ▲
                                   spi_sck_o, spi_cs_n_o, spi_dq_o, spi_dq_oe_o     spi_dq_i

Parameters
----------

================= ======= ===================== ===================================================
name              default legal range           meaning
================= ======= ===================== ===================================================
ADDR_W            12      12 .. 18              Wishbone master byte-address width; the records'
                                                target window is 2^(ADDR_W-2) words (WIN below)
FLASH_BASE        0       0 .. 0xFF_0000        flash byte address of image word 0 (any byte
                                                alignment; a 4 KiB sector boundary keeps field
                                                updates to whole sectors)
DIV_RESET         3       0 .. 255              reset value of CTRL.DIV: 3 gives SCK = 50 MHz at
                                                400 MHz
SDLY_RESET        2       0 .. 15               reset value of CTRL.SDLY, the input-sample delay
RETRIES_RESET     2       0 .. 15               reset value of CTRL.RETRIES, boot retries after a
                                                CRC mismatch
================= ======= ===================== ===================================================

Elaboration fails (``$fatal``) outside a range. FLASH_BASE's bound keeps the longest image
(TOTAL_WORDS_MAX = 16,384 words, 64 KiB) inside the 24-bit flash address space, so no read
wraps. WIN = 2^(ADDR_W-2) is 1,024 words at the default, enough for pundit_calc's window.

Top-level ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - port
     - dir
     - meaning
   * - clk_i, rst_i
     - in
     - the clock; synchronous reset, active high
   * - strap_boot_i, strap_quad_i
     - in
     - straps, asynchronous (board resistors): boot at reset release; quad read. Through
       ``pcalc_sync2``, captured once after each reset (see `Straps`_)
   * - spi_sck_o
     - out
     - serial clock, mode 0 (idle low)
   * - spi_cs_n_o
     - out
     - chip select, active low
   * - spi_dq_o[3:0]
     - out
     - data line outputs: IO0 (SI) on bit 0, IO1 (SO) bit 1, IO2 (WP#) bit 2, IO3 (HOLD#)
       bit 3
   * - spi_dq_oe_o[3:0]
     - out
     - output enables of the four data pads, active high
   * - spi_dq_i[3:0]
     - in
     - data line inputs from the pads, asynchronous; through ``pcalc_sync2``
   * - wbm_cyc_o, wbm_stb_o, wbm_we_o
     - out
     - master cycle, strobe, write (every transfer is a write: ``wbm_we_o`` equals
       ``wbm_cyc_o``)
   * - wbm_adr_o[ADDR_W-1:2]
     - out
     - word address (byte-address bits ADDR_W-1 .. 2; bits 1:0 are 0 and not brought out),
       as the family's slaves take ``wb_adr_i[11:2]``
   * - wbm_sel_o[3:0]
     - out
     - byte selects: 1111 in every transfer (pundit_calc's program store and CSR commands
       need them), 0000 between transfers
   * - wbm_dat_o[31:0]
     - out
     - write data
   * - wbm_ack_i, wbm_err_i
     - in
     - slave responses, synchronous to ``clk_i``. The master reads no data, so it has no
       ``wbm_dat_i``
   * - wb_adr_i[11:2], wb_sel_i[3:0], wb_cyc_i, wb_stb_i, wb_we_i, wb_dat_i[31:0]
     - in
     - Wishbone B4 classic slave, the family's conventions
   * - wb_dat_o[31:0], wb_ack_o, wb_err_o
     - out
     - slave responses, one wait state
   * - boot_busy_o
     - out
     - a boot runs: the master owns the bus
   * - boot_done_o
     - out
     - the last boot wrote its launch word and ended; held until a REBOOT or a reset
   * - boot_fail_o
     - out
     - the last boot failed; held until a REBOOT or a reset
   * - boot_cause_o[3:0]
     - out
     - the cause code while ``boot_fail_o`` is high (table in `Errors`_), 0 otherwise
   * - irq_o
     - out
     - level: an enabled cause is set

Every output is driven from a flop. At most one of ``boot_busy_o``, ``boot_done_o``,
``boot_fail_o`` is high.

Units and interfaces
--------------------

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - unit
     - file
     - role and ports besides ``clk_i``, ``rst_i``
   * - pundit_boot
     - rtl/boot/pundit_boot.sv
     - top: parameters, range checks, flat ports, instances and interfaces
   * - pcom_wb_front
     - rtl/common/pcom_wb_front.sv
     - the family's Wishbone front end; ``pcom_reg_if.front``
   * - pboot_regs
     - rtl/boot/pboot_regs.sv
     - parameters DIV_RESET, SDLY_RESET, RETRIES_RESET; address decode, refusal rules,
       CSRs, causes, ``irq_o``; ``pcom_reg_if.regs``, ``pboot_cfg_if.regs``, ``pboot_boot_if.regs``,
       ``pboot_cmd_if.regs``
   * - pboot_seq
     - rtl/boot/pboot_seq.sv
     - parameters ADDR_W, FLASH_BASE; the strap synchronizer and capture, the boot
       sequencer, image checks, word and record counters, try counter, launch hold-back,
       cause and detail; outputs ``boot_busy_o``, ``boot_done_o``, ``boot_fail_o``,
       ``boot_cause_o``; ``pboot_boot_if.seq``, ``pboot_cfg_if.seq``,
       ``pboot_frame_if.client``, ``pboot_word_if.client``, ``pboot_crc_if.seq``,
       ``pboot_wbm_if.seq``
   * - pboot_crc
     - rtl/boot/pboot_crc.sv
     - CRC-32 register and its 32-bit step (``crc32_step``); ``pboot_crc_if.crc``
   * - pboot_wbm
     - rtl/boot/pboot_wbm.sv
     - parameter ADDR_W; the master's bus flops, the time-out counter; ``wbm_*`` ports,
       ``pboot_wbm_if.wbm``, ``pboot_cfg_if.wbm``
   * - pboot_cmd
     - rtl/boot/pboot_cmd.sv
     - the command unit: command frames, busy polling, poll counter, RESULT, the buffer's
       one port (host access forwarded while idle); ``pboot_cmd_if.cmd``,
       ``pboot_cfg_if.cmd``, ``pboot_frame_if.client``, ``pboot_word_if.client``,
       ``pboot_buf_if.cmd``
   * - pboot_buf
     - rtl/boot/pboot_buf.sv
     - the 256-byte buffer wrapper: 64 words of 32 flops, not reset (so ``clk_i`` only),
       byte-lane writes, combinational read; ``pboot_buf_if.store``
   * - pboot_mux
     - rtl/boot/pboot_mux.sv
     - combinational: joins the sequencer's and the command unit's client ports onto the
       engine's and the assembler's, the sequencer's while its ``active`` is high; three
       ``pboot_frame_if`` and three ``pboot_word_if`` ends
   * - pboot_spi
     - rtl/boot/pboot_spi.sv
     - the SPI engine: half-period counter, frame phases, CS-high timer, output shift
       register, the sample delay line, the word credit; ``spi_sck_o``, ``spi_cs_n_o``,
       ``spi_dq_o``, ``spi_dq_oe_o``; ``pboot_frame_if.spi``, ``pboot_sample_if.spi``,
       ``pboot_cfg_if.spi``
   * - pboot_asm
     - rtl/boot/pboot_asm.sv
     - the word assembler: ``pcalc_sync2`` (WIDTH 4) on ``spi_dq_i``, input shift register,
       byte count, word register; ``pboot_sample_if.asm``, ``pboot_word_if.asm``
   * - pcalc_sync2
     - rtl/pcalc_sync2.sv
     - the shared synchronizer: WIDTH 4 in ``pboot_asm``, WIDTH 2 (straps) in ``pboot_seq``,
       reset value 0

Every interface has a ``monitor`` modport (all inputs) for the bound checkers, and no
parameters: widths come from the package (word addresses 16 bits, of which the master
drives ADDR_W-2). ``pcom_reg_if`` is in the family chapter. An event "at the edge ending
a clock" is a signal high in that clock.

The top's interface instances, which the bound checkers take: ``reg_bus``, ``cfg_bus``,
``boot_bus``, ``cmd_bus``, ``buf_bus``, ``crc_bus``, ``wbm_bus``, ``sample_bus``; the
frame ports ``seq_frame_bus``, ``cmd_frame_bus`` (the clients' ends) and ``spi_frame_bus``
(the engine's); the word ports ``seq_word_bus``, ``cmd_word_bus`` and ``asm_word_bus``
(the assembler's). The sequencer's state flop is ``u_seq.state_q`` (``seq_state_e``).

.. list-table:: pboot_cfg_if (modports regs, spi, seq, wbm, cmd, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - div[7:0], sdly[3:0], quad, retries[3:0]
     - regs
     - CTRL.DIV, CTRL.SDLY, CTRL.QUAD, CTRL.RETRIES
   * - cs_high[7:0], timeout[7:0]
     - regs
     - TIMING.CS_HIGH, TIMING.TIMEOUT
   * - poll_limit[23:0]
     - regs
     - POLL_LIMIT

.. list-table:: pboot_frame_if (modports client, spi, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - active
     - client
     - the client owns the engine: the sequencer from the edge it enters START to the edge
       it enters DONE, FAIL or IDLE; the command unit while CMD_BUSY. Never both
   * - start
     - client
     - one clock, only while ``idle``: the engine takes the descriptor at the edge ending
       this clock
   * - opcode[7:0], addr_en, addr[23:0], dummy_en, quad, dir
     - client
     - the frame: opcode; 24 address bits if ``addr_en``; 8 dummy clocks if ``dummy_en``;
       data phase ``dir_e`` (none, in, out), on four lines if ``quad`` (in only)
   * - len_load, len_bytes[16:0]
     - client
     - data-phase length in bytes (1 .. 65,536; 65,536 as 0x10000), taken at the edge
       ending a clock with ``len_load``, with ``start`` or later, once per frame
   * - stop
     - client
     - end the frame early (the stop rule of `SPI engine`_); level, ignored while ``idle``
   * - tx_byte[7:0]
     - client
     - the next data-out byte, valid whenever the engine may take it
   * - idle
     - spi
     - flop: no frame active or waiting; 1 from the edge at which CS rises (or a waiting
       frame is dropped) to the edge at which the engine takes a ``start``
   * - tx_take
     - spi
     - the engine loads ``tx_byte`` into its output shift register at the edge ending this
       clock; the client moves to the next byte there

.. list-table:: pboot_sample_if (modports spi, asm, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - sample
     - spi
     - the delayed strobe of one data-in rise: the assembler shifts in the synchronizer
       output at the edge ending this clock (`Sampling`_)
   * - quad
     - spi
     - with ``sample``: four bits (``spi_dq_i[3:0]``, IO3 the most significant) instead of
       one (``spi_dq_i[1]``)
   * - last
     - spi
     - with ``sample``: the last data bit of the frame; the assembler emits the word even
       if it holds fewer than four bytes
   * - flush
     - spi
     - discard the partial word and the word register at the edge ending this clock (a
       frame's start, the clock before CS falls, and a stop's CS rise)
   * - taken
     - asm
     - the client popped a word at the edge ending this clock (``word_if.valid &
       word_if.ready``), for the engine's credit

.. list-table:: pboot_word_if (modports asm, client, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - valid, data[31:0], nbytes[2:0]
     - asm
     - flops: the word register holds a word of ``nbytes`` (1 .. 4) bytes, flash byte 4j
       + i in bits 8i+7 .. 8i (little-endian); bytes at and above ``nbytes`` are 0
   * - ready
     - client
     - the client pops the word at the edge ending this clock (with ``valid``)

.. list-table:: pboot_crc_if (modports seq, crc, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - clear
     - seq
     - load CRC_INIT at the edge ending this clock (wins over ``update``)
   * - update, data[31:0]
     - seq
     - fold ``data`` into the register: ``crc <= crc32_step(crc, data)``
   * - value[31:0]
     - crc
     - ``crc ^ CRC_XOR_OUT``: the CRC-32 of every word folded in since the last clear

.. list-table:: pboot_wbm_if (modports seq, wbm, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - req, word_adr[15:0], data[31:0]
     - seq
     - a write of ``data`` to word address ``word_adr`` (bits ADDR_W-3 .. 0 used; the rest
       are 0 by the image checks)
   * - idle
     - wbm
     - flop: no transfer (``wbm_cyc_o`` low)
   * - take
     - wbm
     - ``req & (idle | wbm_ack_i & ~wbm_err_i)``, combinational: the master starts the
       transfer at the edge ending this clock; the sequencer pops the word there
   * - ack, err, timeout
     - wbm
     - the transfer ends at the edge ending this clock: ``wbm_ack_i`` (and not
       ``wbm_err_i``), ``wbm_err_i``, or the time-out

.. list-table:: pboot_boot_if (modports seq, regs, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - strap_load, strap_boot, strap_quad
     - seq
     - the straps are captured at the edge ending the clock with ``strap_load`` (R + 3);
       the two levels are the capture flops (STATUS.STRAP_*)
   * - strap_quad_sync
     - seq
     - the quad strap's synchronizer output, which the capture flop loads at that edge;
       CTRL.QUAD loads it at the same edge, so the first boot read already uses it
   * - busy, done, fail, cause, detail
     - seq
     - the flops behind ``boot_busy_o``, ``boot_done_o``, ``boot_fail_o``,
       ``boot_cause_o`` (``cause_e``) and STATUS.DETAIL (``detail_e``)
   * - try_count[3:0], words[15:0], records[7:0], crc_value[31:0]
     - seq
     - STATUS.TRY, PROGRESS.WORDS, PROGRESS.RECORDS, CRC
   * - done_set, fail_set
     - seq
     - the boot ends at the edge ending this clock: BOOT_DONE or BOOT_FAIL cause
   * - reboot
     - regs
     - a REBOOT command is accepted at the edge ending this clock

.. list-table:: pboot_cmd_if (modports regs, cmd, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - start, op, len[8:0], addr[23:0]
     - regs
     - a flash command (``cmd_op_e``, REBOOT excepted) is accepted at the edge ending
       this clock, with CMD.LEN and FLASH_ADDR
   * - busy
     - cmd
     - flop: STATUS.CMD_BUSY, from the accepting edge to the completing edge
   * - done_set, timeout_set
     - cmd
     - the command completes at the edge ending this clock: CMD_DONE, or CMD_TIMEOUT
   * - result[23:0]
     - cmd
     - RESULT
   * - buf_idx[5:0], buf_we, buf_be[3:0], buf_wdata[31:0]
     - regs
     - a host buffer access in this clock (``req`` to the buffer window); ``buf_we`` only
       for an accepted, unrefused write
   * - buf_rdata[31:0]
     - cmd
     - buffer word ``buf_idx``, combinational

.. list-table:: pboot_buf_if (modports cmd, store, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - idx[5:0], we, be[3:0], wdata[31:0]
     - cmd
     - write the lanes set in ``be`` of word ``idx`` at the edge ending this clock
   * - rdata[31:0]
     - store
     - word ``idx``, combinational

The buffer is 2,048 bits, so it stays flops: the family's RAM wrapper maps only arrays over
4,096 bits to the platform's macros, and the platform's one-port RAM has no write mask,
which the host's byte writes need. A wrapper of its own (as pundit_kam's storage) keeps the
one place where a macro would go. It has one port: the host reaches it only while no
command runs (refused otherwise), so the command unit and the host never need it in the
same clock.

Assumed flash part
------------------

Any 3-byte-address SPI NOR part with these commands, as the common parts' command tables
give them; the block reads no SFDP table and writes no status or configuration register.

=============== ====== ================================================================
command         opcode frame (every field MSB first on IO0 unless stated)
=============== ====== ================================================================
FAST READ       0x0B   opcode, 24-bit address, 8 dummy clocks, data on IO1
QUAD OUTPUT     0x6B   opcode and address on IO0, 8 dummy clocks, data on IO3..IO0 (a
FAST READ              byte as two nibbles, high nibble first, IO3 the nibble's MSB)
READ JEDEC ID   0x9F   opcode, 3 bytes on IO1: manufacturer, memory type, capacity
READ STATUS     0x05   opcode, status byte on IO1; bit 0 is WIP (write in progress)
WRITE ENABLE    0x06   opcode; sets the part's write-enable latch
PAGE PROGRAM    0x02   opcode, address, 1 .. 256 data bytes; the part wraps inside its
                       256-byte page, so the block refuses a page crossing
SECTOR ERASE    0x20   opcode, address; erases the 4 KiB sector holding the address
=============== ====== ================================================================

Further assumptions: mode 0 (SCK idle low, the part samples IO0 on SCK's rising edge and
drives its outputs after the falling edge); a read streams successive bytes for as long as
SCK runs and CS is low, and SCK may stop for any time while low; CS high ends every
command; the part's output hold after CS rises is no shorter than after a falling SCK edge
(both have a minimum of 0 ns in the common parts); a quad read needs the part's quad-enable
bit already set (non-volatile), which the block does not set; with quad enable clear, IO2
and IO3 are WP# and HOLD#, which the block drives high. Common parts run 0x0B and 0x6B up
to about 100 to 133 MHz: DIV 0 (200 MHz) exceeds them and exists for faster parts and for
the throughput limit the tests measure.

SPI engine
----------

H = DIV + 1 is the half period in clocks: SCK = clk / 2H (DIV 3: 50 MHz; DIV 0: 200 MHz).
A frame is a run of R rises; the engine shifts out the opcode, the address and data-out
bytes MSB first on IO0, one bit per rise, and samples data-in bits on the rises of the data
phase.

Edges of a frame, with C0 the edge at which ``spi_cs_n_o`` falls and no pause:

=================================== ==========================================================
edge                                what changes
=================================== ==========================================================
C0                                  CS low; ``spi_dq_oe_o`` = 1101, ``spi_dq_o`` = {1, 1, 0,
                                    first bit}: IO2 and IO3 driven high, IO1 an input
rise k (k = 0 .. R-1): C0 + H + 2Hk SCK high
fall k: rise k + H                  SCK low; IO0 takes output bit k + 1 (0 after the last
                                    output bit, in dummy and data-in clocks)
fall 31 of a quad read              ``spi_dq_oe_o`` = 0000: the part drives all four lines
                                    from fall 39
fall R-1                            CS high with SCK low; ``spi_dq_oe_o`` = 0000,
                                    ``spi_dq_o`` = 0000
=================================== ==========================================================

Between frames (and after reset) CS is high, SCK low, every enable off; the board's
pull-ups hold the lines. A frame's clocks are 2H·R from CS low to CS high, plus pauses.

Rises R of each frame:

================== ================================ =============================
frame              R                                data phase
================== ================================ =============================
boot read, single  40 + 32·TOTAL_WORDS              in, from rise 40
boot read, quad    40 + 8·TOTAL_WORDS               in (4 lines), from rise 40
READ_ID            8 + 24 = 32                      in, from rise 8
READ_STATUS        8 + 8 = 16                       in, from rise 8
WRITE_ENABLE       8                                none
PAGE_PROGRAM       32 + 8·LEN                       out, from rise 32
SECTOR_ERASE       32                               none
READ (command)     40 + 8·LEN, quad 40 + 2·LEN      in, from rise 40
================== ================================ =============================

CS-high time. CS falls at the first edge at which the engine holds a taken ``start`` and
at least CS_HIGH' = max(1, TIMING.CS_HIGH) edges have passed since CS rose; the last reset
edge R counts as a CS rise. A start taken at edge S therefore gives C0 = max(S,
E_cs + CS_HIGH'), E_cs the last CS rise. The reset value 20 is 50 ns.

The host chooses CS_HIGH for the part and the board: at least the part's minimum CS-high
time, and, after a quad read, at least the part's output-disable time after CS rises plus
the board's round trip, since the next frame drives IO0, IO2 and IO3 from its CS fall and
the part still drives all four lines until its outputs turn off. The block does not check
the value; a shorter one makes the two drivers fight on the data lines for those clocks.

Word credit and pauses. A data-in word is four bytes of the data phase: 32 rises single,
8 quad (a short last word fewer). The engine counts, per frame, the words whose first rise
has happened and the words the client has taken (``taken``); their difference is the
number *outstanding*, at most WORD_SLOTS = 2 (the assembler's shift register and its word
register). The first rise of data word j happens at its nominal edge only if, in the clock
before that edge, fewer than 2 words are outstanding and either the length is loaded or j <
PRELEN_WORDS = 6; otherwise SCK stays low and the rise happens at the first later edge
whose preceding clock meets both. A pause therefore only ever lengthens the low half before
the first rise of a word; every high half is exactly H clocks and every other low half
exactly H. Every later edge of the frame moves by the pause. Both conditions are the
engine's flops in that clock: a word taken, or the length loaded, at the rise's own edge
counts from the next clock. No data is lost: a word's bits are only clocked out of the part
when there is room for them.

Before the boot's length is known (image word 2), the engine reads at most six words; the
credit keeps it at four by the time word 2 is taken, and every image has at least six.

Stop. In a clock with ``stop`` high and the engine not idle: a frame waiting for its
CS-high time is dropped at the edge ending that clock (CS never falls); with CS low and
SCK low, CS rises at the edge ending that clock; with SCK high, SCK falls and CS rises
together at the edge at which the high half ends. The delay line is cleared and the
assembler flushed at that edge; the frame's remaining data is discarded.

Sampling
~~~~~~~~

The data lines are sampled as asynchronous inputs: ``spi_dq_i`` passes through
``pcalc_sync2`` (WIDTH 4) in the assembler, and a delay line in the engine times the
sample. For a data-in rise at edge E:

* the synchronizer's first flop captures the pin at edge E + SDLY (SDLY = CTRL.SDLY,
  0 .. 15);
* its second flop holds that value from edge E + SDLY + 1;
* ``sample`` is high in the clock ending at E + SDLY + 2, where the assembler shifts it in.

The engine's delay line is a shift register of rise strobes (16 taps and the two
synchronizer stages); the tap SDLY feeds ``sample``. Several bits may be in flight at once
(SDLY + 2 > 2H), and they arrive in order. The line is cleared at a stop and at the edge at
which the engine takes a ``start`` (see `Word assembler`_).

Why this is safe. The sample point is timed in clocks from the block's own SCK edge, so
with a correct SDLY the data is stable around the first flop's capturing edge and it does
not go metastable. But the round trip (output pad, board, the part's clock-to-output,
board, input pad) is an analog delay that varies with the part, the board, voltage and
temperature, and a part that drives nothing leaves the line floating: the pin can change
at any point of the clock, so the input is asynchronous to ``clk_i`` in the sense that
matters. The second flop gives a metastable first flop a full clock to resolve before any
logic uses it, at a fixed latency of two clocks that the delay line absorbs. The four
lines are synchronized each on its own; a nibble can mix old and new bits only when the
sample point is outside the data window, and then the data is wrong anyway (the CRC and
the image checks catch it).

Choosing SDLY. Let D_min and D_max (in clocks, real) be the round trip from the clock edge
that changes ``spi_sck_o`` to the change of data at the pin, the part's output hold and
clock-to-output included, and t_s the first flop's setup and hold margin. The data of a
rise at E is at the pin from E - H + D_max to E + H + D_min, so SDLY must meet

   D_max - H + t_s  <=  SDLY  <=  H + D_min - t_s.

SDLY = ceil(D_max + t_s) meets the lower bound for every DIV, and the upper one while the
round trip's spread D_max - D_min stays below H - 2 t_s. SDLY = 0 is the plain mode-0
sample on the rising edge. The reset value 2 (5 ns after the rise, 15 ns after the part's
falling edge at DIV 3) suits a part with a clock-to-output of up to about 8 ns and a
few ns of pads and board.

Word assembler
--------------

The assembler shifts in one bit (``spi_dq_i[1]``) or one nibble (``spi_dq_i[3:0]``) per
``sample``, MSB first within each byte; bytes fill lanes 0, 1, 2, 3 of a word in flash
order, so flash bytes b0 b1 b2 b3 give the word {b3, b2, b1, b0}. At the edge that shifts
in a word's last bit (the 32nd bit, or with ``last``) the word goes straight into the word
register if the register is empty or popped at that edge; otherwise the shift register
holds the complete word (the credit guarantees no new bit arrives) and moves it at the edge
that pops the register. ``flush`` empties both.

A frame's start. At the edge at which the engine takes a ``start`` it flushes the assembler
and clears its delay line, and it flushes again at the edge at which CS falls. A frame
that ended without a stop can leave data behind: a word still in the word register when a
boot ended in DRAIN (a record write's ERR or time-out after the read had ended leaves the
CRC word there), and strobes still in the delay line for up to SDLY + 2 - H clocks after
the CS rise. Neither belongs to the new frame, and every client starts a frame only once it
has taken the words it wants from the one before, so nothing a client needs is lost. No
word of the new frame exists before its first data rise, so these clears move no edge of
the frame.

CRC-32
------

IEEE 802.3's CRC-32 as zlib's ``crc32`` computes it: reflected, polynomial 0xEDB88320,
initial value and final XOR 0xFFFFFFFF, over the image's bytes in flash order. In words:
``crc32_step(crc, w)`` processes w's bits 0 to 31 in turn, which is bytes b0 to b3 each LSB
first. The unit folds one word per clock: a 32 x 32 XOR matrix, each output bit the XOR of
at most 32 register and data bits, about five levels of two-input XOR, well inside 2.5 ns.
Folding a 32-bit word into the 32-bit register depends only on crc ^ w, so the unit XORs
the two and reduces each row of the matrix (``crc32_rows`` in the package, built from
``crc32_step``) in one balanced XOR tree.
Examples (``value`` after folding the words from a clear):

=========================================================== ==============
words                                                       value
=========================================================== ==============
none                                                        0x0000_0000
0x3433_3231 (bytes "1234")                                  0x9BE3_E0A3
0x544F_4250, 0x0000_0001, 0x0000_0006                       0x6044_2F58
=========================================================== ==============

Image format
------------

Little-endian 32-bit words in flash from byte address FLASH_BASE; word i is at bytes
FLASH_BASE + 4i .. + 4i + 3, least significant byte first.

======================== ============================ =============================================
image word               name                         contents
======================== ============================ =============================================
0                        MAGIC                        0x544F_4250 (bytes "PBOT")
1                        FORMAT                       bits 7:0 VERSION = 1; 15:8 reserved, 0; 31:16
                                                      RECORD_COUNT
2                        LENGTH                       bits 15:0 TOTAL_WORDS, the image's length in
                                                      words, this header and the CRC included;
                                                      31:16 reserved, 0
3 ..                     record r = 0 .. COUNT-1      a record header: bits 15:0 WORD_ADDR, 31:16
                                                      COUNT; then COUNT payload words, written to
                                                      word addresses WORD_ADDR, WORD_ADDR + 1, ..
TOTAL_WORDS - 3          LAUNCH_ADDR                  bits 15:0 word address of the launch write;
                                                      31:16 reserved, 0
TOTAL_WORDS - 2          LAUNCH_DATA                  the launch word
TOTAL_WORDS - 1          CRC                          CRC-32 of image words 0 .. TOTAL_WORDS - 2
======================== ============================ =============================================

So TOTAL_WORDS = 3 + sum over records (1 + COUNT) + 3. The launch record is held back: the
sequencer keeps LAUNCH_ADDR and LAUNCH_DATA in flops and writes them only once the CRC
word matched. Every write selects all four bytes. For pundit_calc the records are its
program (word 0 up) and any register words, the launch record 0x200 (CSR at byte 0x800)
with 0x0000_0100: START from ENTRY 0.

Limits, with WIN = 2^(ADDR_W-2) words:

============================== ============================================================
field                          limit
============================== ============================================================
RECORD_COUNT                   0 .. RECORDS_MAX = 255
TOTAL_WORDS                    6 + 2·RECORD_COUNT .. TOTAL_WORDS_MAX = 16,384 (64 KiB)
a record's COUNT               1 .. WIN - WORD_ADDR: the record stays inside the window
a record's extent              the header at word p: p + 1 + COUNT + 3 <= TOTAL_WORDS, so the
                               launch record and the CRC still follow it
LAUNCH_ADDR's word address     below WIN
============================== ============================================================

Malformed, exactly: one of the following, found at the pop of the word named; the first
malformed word ends the boot. STATUS.DETAIL shows the lowest code that applies to that word,
from the edge at which the boot ends, with CAUSE MALFORMED; it reads 0 until then.

==== ================ =============== =============================================================
code detail           word            condition
==== ================ =============== =============================================================
1    VERSION          FORMAT          VERSION != 1
2    RESERVED         FORMAT, LENGTH, a reserved bit is set (FORMAT 15:8, LENGTH 31:16,
                      LAUNCH_ADDR     LAUNCH_ADDR 31:16)
3    RECORD_COUNT     FORMAT          RECORD_COUNT > 255
4    TOTAL_WORDS      LENGTH          TOTAL_WORDS < 6 + 2·RECORD_COUNT or > 16,384
5    LENGTH           LAUNCH_ADDR     the launch record does not start at TOTAL_WORDS - 3 (words
                                      left over after the last record)
6    RANGE            record header,  COUNT = 0, or WORD_ADDR + COUNT > WIN; LAUNCH_ADDR's word
                      LAUNCH_ADDR     address >= WIN
7    PAST_END         record header   p + 1 + COUNT + 3 > TOTAL_WORDS
==== ================ =============== =============================================================

Not malformed but their own causes: MAGIC all ones (BLANK_ONES), all zeros (BLANK_ZEROS),
any other value but 0x544F_4250 (BAD_MAGIC).

Example, one record of one word at word 0x10 and pundit_calc's START: 0x544F_4250,
0x0001_0001, 0x0000_0008, 0x0001_0010, 0x1234_5678, 0x0000_0200, 0x0000_0100,
and the CRC word 0x6F9C_6040. The smallest image (no record) is 0x544F_4250, 0x0000_0001,
0x0000_0006, 0x0000_0200, 0x0000_0100 and its CRC 0x41B2_3A46.

Boot sequence
-------------

Straps
~~~~~~

The straps pass through ``pcalc_sync2`` (WIDTH 2, reset value 0). With R the last reset
edge, the first flop takes the pins at R + 1, the second at R + 2, and the capture flops
load at R + 3 (``strap_load``); the sequencer decides at that edge too. The straps must hold
their levels from before R until after R + 1; they are sampled once per reset. At R + 3
CTRL.QUAD loads ``strap_quad``; from then on the host may change it for a REBOOT. With the
boot strap clear the sequencer goes to IDLE: no SPI frame and no bus cycle until a REBOOT.

Sequencer
~~~~~~~~~

::

   reset ─► STRAP ─(R+3, strap clear)─► IDLE ──REBOOT──┐
              │ (R+3, strap set)                        ▼
              └────────────────────────────────────► START ─┐ start the read frame
                     ┌──────────────────────────────────────┘
                     ▼
   ┌─────────────► MAGIC ─► FORMAT ─► TOTAL ─► REC_HDR ⇄ PAYLOAD ─► LAUNCH_A ─► LAUNCH_D ─► CRC
   │ retry (CRC,     │ every word checked at its pop; an image error, a CRC                  │ match
   │ TRY < RETRIES): │ mismatch, or ERR or time-out of a record write                        ▼
   │ start the read  ▼                                                                 LAUNCH (write)
   └────────────── DRAIN (stop the engine, let the master finish) ◄── ERR, time-out ─────────┤
                     │ engine and master idle, no retry                                      │ ACK
                     ▼                                                                       ▼
                   FAIL ──REBOOT──► START                           DONE ◄─(engine idle)── FINISH

One image word is popped per clock at most. In every state but PAYLOAD the sequencer pops a
word in the first clock it is valid; in PAYLOAD it pops a word only with ``take`` (the master
starts its write at that edge), and a matching CRC word is popped with the launch write's
``take``. At the pop of image word i PROGRESS.WORDS becomes i + 1 (so N after a whole
image, the CRC word included); at each pop of a word i < TOTAL_WORDS - 1 the CRC folds the
word in; the checks of `Image format`_ act at the same edge.

=============== ==================================================================================
state           what the pop of the word does
=============== ==================================================================================
START           (no pop) ``start`` for the boot read: opcode 0x6B if CTRL.QUAD else 0x0B, address
                FLASH_BASE, dummy clocks, data in; CRC cleared, word index, record counter 0;
                to MAGIC at the same edge
MAGIC           magic check (BLANK_ONES, BLANK_ZEROS, BAD_MAGIC)
FORMAT          VERSION, reserved bits, RECORD_COUNT kept
TOTAL           TOTAL_WORDS checked and kept; ``len_load`` with 4·TOTAL_WORDS bytes at this edge;
                to REC_HDR, or LAUNCH_A if RECORD_COUNT = 0
REC_HDR         RANGE and PAST_END checks; address and count kept; to PAYLOAD
PAYLOAD         ``take``: the master writes the word at the next word address; after COUNT words,
                PROGRESS.RECORDS + 1 and to REC_HDR or, after the last record, LAUNCH_A
LAUNCH_A        LENGTH, reserved, RANGE checks; the address held
LAUNCH_D        the launch word held
CRC             compare ``crc_if.value`` with the word: equal: the master takes the launch write
                at this edge (to LAUNCH); unequal: to DRAIN, a retry if TRY < RETRIES, else the
                CRC cause
=============== ==================================================================================

After LAUNCH the sequencer waits for the master's ACK (FINISH), then for the engine to be
idle. The boot ends at the edge ending the first clock in which the engine and the master
are both idle, at or after the edge of the launch ACK (success) or of the error detection
(DRAIN): at that edge ``boot_busy_o`` falls, ``boot_done_o`` or ``boot_fail_o`` rises
with ``boot_cause_o``, and BOOT_DONE or BOOT_FAIL sets. A retry instead starts the next
read in that first idle clock (``start`` in it): CRC cleared, TRY + 1, PROGRESS 0, and the
records are written again.

``boot_busy_o`` rises at R + 3 (strap set) or at the edge that accepts a REBOOT, which also
clears ``boot_done_o``, ``boot_fail_o``, ``boot_cause_o``, DETAIL, TRY and PROGRESS.

Writes before the CRC is known. Records stream: each payload word is written as it
arrives, long before the CRC word is read. A failed boot (a CRC mismatch, a malformed
record, ERR or a time-out) therefore leaves whatever records it wrote in the slaves, in
part or with wrong data, but never writes the launch word. The host or the board must
assume, after ``boot_fail_o``, that every window the image targets holds undefined data and
that the launched block was never started (pundit_calc stays halted after its reset); a
REBOOT or a reset rewrites them from the start.

Errors
~~~~~~

Each error ends the boot with its own cause, ``boot_fail_o`` and no launch word. At the
detecting edge the sequencer enters DRAIN: ``stop`` to the engine, no new transfer, a
transfer in progress runs to its end (its ERR or time-out after an earlier error is
ignored: the first cause stands). The master starts no cycle from the detecting edge until
a REBOOT. When a bus error (ERR or time-out) ends a transfer at the same edge as a word's pop
finds an image error or a CRC mismatch, the word's finding stands (and a CRC mismatch is
retried as usual).

==== ============ =========================== ====================================================
code cause        detected at                 meaning
==== ============ =========================== ====================================================
0    NONE         \-                          no failure (or boot running, or done)
1    BLANK_ONES   pop of word 0               MAGIC = 0xFFFF_FFFF: an erased part, or no part with
                                              the data line pulled up
2    BLANK_ZEROS  pop of word 0               MAGIC = 0: no part with the line pulled down, or a
                                              line held low
3    BAD_MAGIC    pop of word 0               any other value but the magic
4    MALFORMED    pop of the word             a limit of `Image format`_; STATUS.DETAIL says which
5    CRC          pop of the CRC word         mismatch after RETRIES retries of the whole boot
6    WB_ERR       the ERR edge                a slave answered ERR to a record or launch write
7    ACK_TIMEOUT  the time-out edge           no ACK or ERR within TIMING.TIMEOUT wait states
==== ============ =========================== ====================================================

Codes 8 .. 15 are not used. Only a CRC mismatch is retried: the other errors are not
transient in the way a disturbed read is (a blank part stays blank), and a header hit by a
disturbance shows as MALFORMED or BAD_MAGIC with no retry.

Reset in the middle of a boot or a command: every output flop takes its reset value at the
reset edge, so CS is high and SCK, CYC and STB are low in the clock after it; a slave's
response in that clock is ignored. The part ends the command at CS high (a page program or
erase already started continues inside the part; the next boot's read waits for nothing,
so a board must not reset inside an erase of the boot sector). The boot starts over from
STRAP.

Boot time
---------

The target: with a slave that answers within one wait state, SCK never pauses inside the
image, and a boot takes the image's SCK periods times 2H plus a fixed overhead. With N =
TOTAL_WORDS, b = 32 (single) or 8 (quad), H = DIV + 1, CS_HIGH' = max(1, CS_HIGH) and w the
launch write's wait states, the edges are:

======================== =====================================================================
edge                     value
======================== =====================================================================
C0 (CS falls)            R + max(4, CS_HIGH') after reset (start at R + 4); A + 1 or later by
                         the CS-high rule after a REBOOT accepted at A
E_L (last rise)          C0 + 2H·(40 + bN) - H
E_cs (CS rises)          E_L + H
P (CRC word popped, the  E_L + SDLY + 3
launch write starts)
launch ACK seen          P + w + 1
D (done)                 max(P + w + 1, E_cs) + 1
======================== =====================================================================

so from the last reset edge R, with the family's one-wait-state slaves (w = 1):

   T_boot = D - R = max(4, CS_HIGH') + 2H·(40 + b·N) + max(SDLY + 6 - H, 1) clocks.

The term 2H·b·N is the image's bit count times the SCK period (32N bits, on one line or
four); the overhead is the CS-high wait, the 40 SCK periods of opcode, address and dummy
clocks, and the tail from the last rise to DONE. There is no per-record term: record
headers are image words read at the SPI rate like the payload, and the sequencer takes
each in one clock. At the reset values (CS_HIGH 20, SDLY 2):

================================== ====== ====================== ======================
image                              N      DIV 3 (50 MHz)         DIV 0 (200 MHz)
================================== ====== ====================== ======================
smallest (no record), single       6      20 + 8·232 + 4 = 1,880 20 + 2·232 + 7 = 491
smallest, quad                     6      20 + 8·88 + 4 = 728    20 + 2·88 + 7 = 203
pundit_calc (98-word program, one  105    27,224                 6,827
record, START), single
the same, quad                     105    7,064                  1,787
================================== ====== ====================== ======================

These are the specification's figures; the tests measure them (`Verification plan`_).
A retry adds, from the CRC pop P: the next read starts its CS-high wait at max(P, E_cs) + 1
and CS falls at max(max(P, E_cs) + 1, E_cs + CS_HIGH'), then the frame as above.

When SCK never pauses. Word n's first rise needs word n - 2 taken by the edge before it;
word n - 2 is in the word register from (its last rise) + SDLY + 2. With W = 2H·b clocks per
word, a word may wait at most 2H·(b + 1) - SDLY - 4 clocks in the word register without
pausing SCK. A header or record word waits 0 clocks. A payload word waits only while the
master still has the previous write: with every write answered within w wait states the
master starts a write every w + 1 clocks at most, so no payload word waits when w + 1 <=
W. SCK never pauses inside the image when

* every slave answers every record write within w wait states with w + 1 <= W and w <=
  TIMING.TIMEOUT (W = 64H single, 16H quad; the tightest case, DIV 0 quad, allows w <= 15;
  the family's slaves have w = 1), and
* SDLY <= 2H·(b + 1) - 4 (only DIV 0 quad limits it: SDLY <= 14; every other setting holds
  for all SDLY 0 .. 15).

At DIV 0 a quad word arrives every 16 clocks and a single word every 64; the master needs
2 clocks per one-wait-state write and the sequencer 1 clock per word, so both keep up with
a margin of 14 and 62 clocks. Otherwise (a slower slave, SDLY 15 at DIV 0 quad) SCK pauses
before the first rise of a word, for as long as the word path is full; no data is lost and
the image is read as before, and the boot takes longer than T_boot by the pauses.

Wishbone master
---------------

One transfer at a time, every transfer a write with ``wbm_sel_o`` = 1111. At the edge E
where ``take`` is high the master loads ``wbm_adr_o`` (the word address's low ADDR_W - 2
bits), ``wbm_dat_o`` and raises ``wbm_cyc_o``, ``wbm_stb_o`` and ``wbm_we_o``; they hold until
the transfer ends. It samples ``wbm_ack_i`` and ``wbm_err_i`` at every edge from E + 1:

* the first edge with ``wbm_err_i`` high ends it with ``err``; with ``wbm_ack_i`` high (and
  not ERR), with ``ack``; a slave with w wait states answers at E + w + 1;
* if neither has been high by edge E + TIMEOUT + 1 (TIMEOUT = TIMING.TIMEOUT, 0 .. 255),
  that edge ends it with ``timeout``: CYC and STB drop there, ending the cycle as the
  classic bus allows; a late response in the next clock is ignored.

At an ``ack`` edge with a new ``take`` the next transfer starts at once (back-to-back, one
transfer per w + 1 clocks); otherwise CYC, STB and WE fall and ``wbm_sel_o`` goes to 0000,
while ``wbm_adr_o`` and ``wbm_dat_o`` hold. The master never has STB without CYC, never two
transfers at once, and never takes a request from the end of a failed or done boot until a
REBOOT (the sequencer raises no ``req`` then).

Command unit
------------

The host writes FLASH_ADDR (and the buffer, for a program), then CMD. A command other than
REBOOT accepted at edge A sets CMD_BUSY at A (a REBOOT sets BOOT_BUSY instead); the unit
starts its first frame in the clock after A, so CS falls at max(A + 1, E_cs + CS_HIGH'). A
frame *ends* in the first clock in which the engine is idle and every data word of the frame
was taken at an earlier edge (the command unit takes each word in the clock it is valid, and
only while bytes of the frame remain to come; its count of them stops at zero); the next
frame's ``start`` is in that clock, or the command completes at the edge ending it (CMD_BUSY
falls, CMD_DONE or CMD_TIMEOUT sets). For a frame with data in, whose last word is popped at
E_L + SDLY + 3, that clock ends at max(E_cs, E_L + SDLY + 3) + 1; for one without, at
E_cs + 1.

=================== ============================================== ==============================
CMD.OP              frames                                         result
=================== ============================================== ==============================
1 READ_ID           0x9F, 3 bytes in                               RESULT = {capacity, type,
                                                                   manufacturer} in 23:0
2 READ_STATUS       0x05, 1 byte in                                RESULT = status in 7:0
3 WRITE_ENABLE      0x06                                           \- (RESULT holds)
4 PAGE_PROGRAM      0x02, FLASH_ADDR, buffer bytes 0 .. LEN-1 out; RESULT = the last status
                    then READ_STATUS polls until WIP = 0
5 SECTOR_ERASE      0x20, FLASH_ADDR; then polls until WIP = 0     RESULT = the last status
6 READ              0x0B or (CTRL.QUAD) 0x6B, FLASH_ADDR, LEN      buffer bytes 0 .. LEN-1;
                    bytes in                                       bytes above keep their
                                                                   values; RESULT holds
7 REBOOT            none: the boot sequence from START             boot status, BOOT_* causes
=================== ============================================== ==============================

RESULT loads at the edge that takes the data word of a READ_ID frame (its three bytes at
once) or of a status frame, that is a READ_STATUS or a busy poll (the status in 7:0, bits
23:8 zero). Each poll of a program or an erase loads it, so after CMD_DONE or CMD_TIMEOUT
it holds the last poll's status; no other frame changes it.

The unit sends no WRITE ENABLE of its own: the host sends it before a program or an erase,
as the part clears its latch after each. Buffer byte i sits in buffer word i / 4, lane
i % 4 (host byte address 0x400 + i). A READ of LEN bytes fills words 0 .. ceil(LEN/4) - 1
with the lanes below LEN; a short last word writes only its ``nbytes`` lanes.

Busy polling (PAGE_PROGRAM, SECTOR_ERASE). After the program or erase frame, READ_STATUS
frames follow, each started in the end clock of the one before (so CS is high for CS_HIGH'
edges between them). A poll whose status has WIP = 0 completes the command with CMD_DONE;
after POLL_LIMIT' = max(1, POLL_LIMIT) polls that all read WIP = 1 the command completes
with CMD_TIMEOUT. A part that answers nothing reads 0xFF (pulled-up IO1): WIP stays 1 and
the poll limit ends the command. The reset value 0xFF_FFFF allows about 6 s at DIV 3, more
than a sector erase needs.

Register map
------------

Byte addresses in the 4 KiB window. Fields not listed read 0 and are ignored on write.

.. list-table::
   :header-rows: 1
   :widths: 9 12 8 13 9 49

   * - address
     - register
     - bits
     - field
     - access
     - meaning, reset value
   * - 0x000
     - STATUS
     - 0
     - BOOT_BUSY
     - R
     - ``boot_busy_o``; 0
   * -
     -
     - 1
     - BOOT_DONE
     - R
     - ``boot_done_o``; 0
   * -
     -
     - 2
     - BOOT_FAIL
     - R
     - ``boot_fail_o``; 0
   * -
     -
     - 3
     - CMD_BUSY
     - R
     - a host command other than REBOOT runs (a REBOOT shows in BOOT_BUSY); 0
   * -
     -
     - 7:4
     - CAUSE
     - R
     - ``boot_cause_o``; 0
   * -
     -
     - 10:8
     - DETAIL
     - R
     - malformed detail, with CAUSE MALFORMED, else 0; 0
   * -
     -
     - 15:12
     - TRY
     - R
     - retries begun in the present or last boot; 0
   * -
     -
     - 16, 17
     - STRAP_BOOT, STRAP_QUAD
     - R
     - the captured straps; 0 until R + 3
   * - 0x004
     - CTRL
     - 7:0
     - DIV
     - R/W
     - SCK = clk / 2(DIV + 1); DIV_RESET
   * -
     -
     - 11:8
     - SDLY
     - R/W
     - input-sample delay in clocks; SDLY_RESET
   * -
     -
     - 12
     - QUAD
     - R/W
     - read with 0x6B (boot and READ); 0, then ``strap_quad`` at R + 3
   * -
     -
     - 19:16
     - RETRIES
     - R/W
     - boot retries after a CRC mismatch; RETRIES_RESET
   * - 0x008
     - TIMING
     - 7:0
     - CS_HIGH
     - R/W
     - minimum CS-high time in clocks, 0 acts as 1; 20
   * -
     -
     - 15:8
     - TIMEOUT
     - R/W
     - ACK time-out in wait states; 16
   * - 0x00C
     - POLL_LIMIT
     - 23:0
     - POLL_LIMIT
     - R/W
     - busy polls before CMD_TIMEOUT, 0 acts as 1; 0xFF_FFFF
   * - 0x010
     - IRQ_EN
     - 3:0
     - enables
     - R/W
     - one per cause, bits as IRQ_CAUSE; 0
   * - 0x014
     - IRQ_CAUSE
     - 0
     - BOOT_DONE
     - R/W1C
     - a boot ended with its launch write; 0
   * -
     -
     - 1
     - BOOT_FAIL
     - R/W1C
     - a boot failed; 0
   * -
     -
     - 2
     - CMD_DONE
     - R/W1C
     - a command (not REBOOT) completed; 0
   * -
     -
     - 3
     - CMD_TIMEOUT
     - R/W1C
     - a program or erase ended at the poll limit; 0
   * - 0x018
     - CMD
     - 3:0
     - OP
     - R/W
     - write: start command OP (``cmd_op_e``); read: the OP of the last accepted CMD write; 0
   * -
     -
     - 24:16
     - LEN
     - R/W
     - bytes for PAGE_PROGRAM and READ, 1 .. 256; read: the LEN field of the last accepted
       CMD write, whatever its OP, even one that takes no length; 0
   * - 0x01C
     - FLASH_ADDR
     - 23:0
     - ADDR
     - R/W
     - flash byte address of the next command; 0
   * - 0x020
     - RESULT
     - 23:0
     - RESULT
     - R
     - see `Command unit`_; 0
   * - 0x024
     - CRC
     - 31:0
     - CRC
     - R
     - the CRC the sequencer computed at the last CRC word (``crc_if.value`` there); 0
   * - 0x028
     - PROGRESS
     - 15:0
     - WORDS
     - R
     - image words popped in the present or last try; 0
   * -
     -
     - 23:16
     - RECORDS
     - R
     - records written completely; 0
   * - 0x400 .. 0x4FC
     - BUF
     - 31:0
     - bytes
     - R/W
     - the buffer, byte i at address 0x400 + i; byte selects honoured; not reset

Refused accesses
----------------

ERR, with no side effect, answers:

* any address not in the map (0x02C .. 0x3FC, 0x500 .. 0xFFC);
* a CSR write whose ``wb_sel_i`` is not 1111 (CSR reads ignore it; buffer accesses honour
  it);
* a write to STATUS, RESULT, CRC or PROGRESS;
* a write to CTRL, TIMING, POLL_LIMIT, FLASH_ADDR or CMD while BOOT_BUSY or CMD_BUSY is set,
  or in the strap window (the sequencer in STRAP, the three clocks after reset);
* a buffer access, read or write, while CMD_BUSY;
* a CMD write with OP 0 or 8 .. 15; with OP PAGE_PROGRAM or READ and LEN 0 or LEN > 256;
  with OP PAGE_PROGRAM and FLASH_ADDR[7:0] + LEN > 256 (a page crossing).

Conditions are those of the accepting clock. Everything else answers ACK; an ERR or a write
loads ``wb_dat_o`` with 0 (the family's rule). The host may read STATUS, IRQ_CAUSE and
every other register at any time, during a boot included.

Interrupts
----------

Four causes, bits as IRQ_CAUSE, the family's convention: sticky, set at the edge of their
event, cleared by writing 1; a set at the same edge as its clear wins. ``irq_o`` loads at
every edge the OR over (IRQ_CAUSE AND IRQ_EN) as they were before that edge.

Reset state
-----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - state
     - after a reset edge
   * - SPI pins
     - ``spi_cs_n_o`` 1, ``spi_sck_o`` 0, ``spi_dq_o`` 0000, ``spi_dq_oe_o`` 0000; engine
       idle, CS-high timer at 0 (the reset edge counts as a CS rise), delay line empty
   * - master
     - ``wbm_cyc_o``, ``wbm_stb_o``, ``wbm_we_o`` 0, ``wbm_sel_o`` 0000, ``wbm_adr_o`` and
       ``wbm_dat_o`` 0, time-out counter 0
   * - slave
     - ``wb_ack_o``, ``wb_err_o``, ``wb_dat_o``, ``irq_o`` 0
   * - sequencer
     - STRAP, step 0; ``boot_busy_o``, ``boot_done_o``, ``boot_fail_o`` 0,
       ``boot_cause_o`` 0, DETAIL 0, TRY 0, PROGRESS 0, CRC register CRC_INIT, CRC 0,
       strap flops and synchronizers 0
   * - assembler
     - synchronizer 0, shift register empty, word register empty
   * - command unit
     - idle, RESULT 0, poll counter 0
   * - registers
     - as the register map; the buffer is not reset

Boot image builder
------------------

``ucode/pboot_image.py`` (Python, standard library only; to be written with the RTL or the
tests) turns assembled images and single words into a flash image:

::

   python3 ucode/pboot_image.py [--addr-w N] [--bin] -o OUT ITEM ...  [--check]
     --image WADDR:FILE   one record: FILE's words (a .hex of ucode/pcalc_asm.py: one header
                          line, then one 32-bit word per line) at word address WADDR
     --word WADDR=VALUE   one record of one word (a register or CSR value)
     --launch WADDR=VALUE the launch record; exactly one, written last whatever its position

Numbers take Python's prefixes (0x...). Records follow the command line's order. The
builder checks every limit of `Image format`_ at ADDR_W = N (default 12) and exits 1 with
``FAIL boot-image: <reason>`` on the first violation. Output: with ``-o OUT.hex``, a first
line ``// generated by ucode/pboot_image.py <arguments>; do not edit, regenerate it``, then
one image word per line as 8 lower-case hex digits, word 0 first (word i goes to flash
bytes FLASH_BASE + 4i .. + 3, little-endian); with ``--bin``, the raw bytes in flash order
instead. On success it prints ``PASS boot-image OUT (N words, R records, crc 0x........)``.
``--check`` writes nothing and fails when OUT differs from what the arguments give. The
CRC is ``zlib.crc32`` of the bytes of words 0 .. N - 2.

pundit_calc's image for the system test (committed with its generator under
``tests/cases/boot/``):

::

   python3 ucode/pboot_image.py -o tests/cases/boot/calc_boot.hex \
       --image 0:ucode/calc.hex --launch 0x200=0x100

Verification plan
-----------------

The tests are written from this chapter by someone other than the RTL designer. A C++
Verilator harness at the ``pundit_boot`` top, from random initial state, assertions on,
named seeds, at ADDR_W 12 and 18 (15 for lint and elab), with:

* a SPI NOR flash model (C++, clocked with ``clk_i``, looking at the pins): the seven
  commands of `Assumed flash part`_, quad output, a write-enable latch (program and erase
  without it are ignored, and it clears after each), program ANDing bits within the page,
  erase to 0xFF, program and erase busy times in clocks with WIP, a round-trip delay of
  D clocks on its outputs, a stuck-busy mode, a blank part (all 0xFF), a part that answers
  nothing (lines undriven: the bench's pull-up or pull-down), and a one-time bit flip in
  a read (a disturbance that a retry cures). Mode 0 checks: SCK low at every CS edge, no
  SCK edge while CS is high, high halves of exactly H clocks and low halves of at least H,
  IO0 changing only at C0 or a falling edge, CS high at least CS_HIGH' clocks, no
  contention (an enable on a line in a clock the part drives it);
* a Wishbone slave model with random wait states, ERR on chosen transfers and silence
  (never answering), recording every write; it checks one transfer at a time, SEL 1111, WE
  high, request held until the response;
* the family's Wishbone bus model on the slave port;
* a reference model of this chapter (the boot sequence, credit and pauses, commands,
  registers), predicting the pins' frames, every master write, the end edge D and every
  register, written from the tables here and using its own CRC (``zlib``-compatible, from
  the polynomial).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - checks
   * - spi_frames
     - every command's frame bit by bit, rise counts of the frame table, output enables
       (1101, quad 0000 from fall 31), CS-high time, at DIV 0, 1, 3 and 255 (short frames)
       and CS_HIGH 0, 1, 20, 255
   * - sample_delay
     - flash round trip D = 0, 1, 2, 5 clocks; every SDLY in the window reads right; the
       window's edges exact; a mis-set SDLY gives wrong data caught by the CRC
   * - boot_single, boot_quad
     - the calculator image and random images: every record word written once, in order,
       with the right address; launch last, once, after the CRC; DONE; T_boot exact at
       DIV 3 and DIV 0 (reset values and REBOOT after a CTRL write), SCK gap counter 0
   * - boot_time
     - T_boot against the formula for N = 6, 105, random and 16,384 (quad), RECORD_COUNT 0,
       1 and 255, SDLY 0 .. 15 at DIV 0, 1, 3, CS_HIGH 1 and 20
   * - pause
     - slaves slower than the no-pause condition (w + 1 > W at DIV 0 quad), SDLY 15 at DIV
       0 quad: pauses only before a word's first rise, no data lost, boot correct, time
       equal to the model's
   * - errors_image
     - BLANK_ONES (blank part, and no part with a pull-up), BLANK_ZEROS (no part, pull-down),
       BAD_MAGIC, each DETAIL 1 .. 7, and two details in one word (lowest code); no launch,
       ``boot_fail_o``, the cause, the stop timing, writes before the error left as written
   * - errors_crc
     - RETRIES 0, 1, 2, 15 with a permanently wrong CRC (CRC cause, TRY = RETRIES, records
       written RETRIES + 1 times); a one-time flip cured by the first retry (DONE, TRY 1)
   * - errors_bus
     - ERR on the first, a middle and the last payload write and on the launch write;
       silence with TIMEOUT 0, 1, 16, 255 (CYC drops at E + TIMEOUT + 1 exactly); an ERR
       during DRAIN after a malformed word (cause stays MALFORMED); ERR and time-out of the
       last payload write after the read ended (CRC word left in the word register, strobes
       still in the delay line at DIV 0 with a large SDLY), then at once a REBOOT (a good
       boot) and each command (right result, no hang), with CS_HIGH 1 and 255
   * - after_end
     - no master cycle after DONE or FAIL until REBOOT; REBOOT after each end, and after
       changing QUAD, DIV, SDLY, RETRIES
   * - straps
     - the four strap combinations; boot clear: no frame, no cycle, IDLE; straps changed
       after R + 1 ignored; REBOOT from IDLE
   * - reset_in_boot
     - reset at random edges of every sequencer state and engine phase (pause, CS-high
       wait, stop), in a transfer: CS high and CYC low in the clock after the reset edge,
       the boot restarts and succeeds; a reset inside each flash command (CMD_BUSY 0 after)
   * - commands, poll_limit
     - READ_ID, READ_STATUS, WRITE_ENABLE, PAGE_PROGRAM (LEN 1, 3, 255, 256; page crossing
       refused, CMD keeping the program accepted before it), SECTOR_ERASE, READ (LEN 1 .. 256,
       single and quad, short last words), each command's OP and LEN read back from CMD
       while it runs and after CMD_BUSY falls; busy poll spacing, POLL_LIMIT 1 and small
       values with a stuck-busy part; a part that answers nothing; a field update (erase,
       program a new image, REBOOT; CMD reads REBOOT after its boot)
   * - registers
     - reset values, read-back, unlisted bits 0; CMD reads the OP and LEN of the last
       accepted write for OP 1 .. 7 (REBOOT during and after its boot), with LEN 0, in range,
       and up to 511 for the OPs that take none; the refusals of `Refused accesses`_ with no
       side effect (the SEL rule on FLASH_ADDR only; no write in the strap window), CMD kept
       through the OP and LEN refusals after an accepted command and through a valid command
       written while CMD_BUSY and while BOOT_BUSY; causes, enables, W1C against a same-edge
       set; back-to-back and dropped cycles (``pcom_wb_checker``)
   * - random
     - named seeds ``boot_mix_a``, ``boot_mix_b``, ``boot_mix_c``: random images, DIV,
       SDLY inside the model's window, slave waits, ERR and silence, commands, resets
   * - system
     - pundit_boot and pundit_calc in a test-only wrapper (the master on pundit_calc's
       slave, ADDR_W 12), the flash model holding ``calc_boot.hex``: after reset, with no
       host action, the keypad plant presses 1 2 + 3 4 = and 7 / 0 = and the display
       capture shows 46 and the error pattern, against pundit_calc's calculator model; single
       and quad at DIV 3

Cover points (each counted by the bench under its label, a miss fails the test target):

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - label
     - event
   * - ``cp_boot_<mode>_<div>``, mode single, quad; div 0, 3 (4)
     - a boot ended DONE with no pause
   * - ``cp_cause_<c>``, c in the seven causes (7)
     - a boot ended FAIL with that cause
   * - ``cp_detail_<d>``, d in the seven details (7)
     - MALFORMED with that detail
   * - ``cp_retry_cured``, ``cp_retry_exhausted``
     - a CRC mismatch then DONE; the CRC cause after RETRIES retries
   * - ``cp_pause_single``, ``cp_pause_quad``
     - SCK paused inside an image
   * - ``cp_stop_sck_low``, ``cp_stop_sck_high``
     - a stop with SCK low and with SCK high (a frame still waiting for its CS-high time
       is never stopped: only an error stops a frame, and none can be found before the
       frame's first word, so the engine's stop in that wait has no cover point at the top)
   * - ``cp_reset_in_<state>`` (16), ``cp_reset_in_cmd_<op>`` (6)
     - a reset in each sequencer state, during each flash command
   * - ``cp_cmd_<op>`` (7), ``cp_cmd_timeout``, ``cp_read_short``
     - each command completed; a poll-limit end; a READ with LEN not a multiple of 4
   * - ``cp_timeout_<t>``, t in 0, 1, 16, 255 (4)
     - an ACK time-out at that TIMEOUT
   * - ``cp_wb_err_first``, ``cp_wb_err_last``, ``cp_wb_err_launch``
     - ERR on the first and last payload write and on the launch
   * - ``cp_records_0``, ``cp_records_255``, ``cp_window_end``, ``cp_total_max``
     - images with no record, 255 records, a record ending at word WIN - 1, N = 16,384
   * - ``cp_strap_<b><q>`` (4), ``cp_reboot_idle``, ``cp_reboot_fail``, ``cp_reboot_done``
     - each strap combination; REBOOT from IDLE, FAIL and DONE
   * - ``cp_refused_<rule>`` (6)
     - each rule of `Refused accesses`_

Properties. Each is a clocked assertion of one expression for SymbiYosys on the unit or top
named, with ``disable iff`` on the reset, and the same property as concurrent SVA in the
bound checkers, run in every Verilator test:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - label
     - property
   * - ``p_master_one``
     - (pboot_wbm) STB only with CYC; CYC, STB, ADR, DAT, SEL held from the start edge until
       ack, err or timeout; no new transfer before the previous one ended
   * - ``p_no_cycle_after_end``
     - (top) no CYC rise while the sequencer is in IDLE, DRAIN, DONE or FAIL or after an
       error was detected in this boot
   * - ``p_launch_after_crc``
     - (pboot_seq) a write to the launch address with the launch data starts only at an edge
       whose clock compared the CRC word equal; at most once per boot; no record write
       after it
   * - ``p_timeout``
     - (pboot_wbm) with no response, CYC falls exactly at E + TIMEOUT + 1
   * - ``p_sck_mode0``
     - (pboot_spi) SCK low whenever CS is high and at every CS edge; SCK high halves exactly
       H clocks; a low half longer than H only before the first rise of a data word
   * - ``p_oe_rules``
     - (pboot_spi) ``spi_dq_oe_o`` is 0000 while CS is high and in a quad read from fall 31;
       ``spi_dq_oe_o[1]`` always 0
   * - ``p_credit``
     - (pboot_spi, pboot_asm) outstanding words <= 2; a complete word never overwrites a
       full word register
   * - ``p_cs_high``
     - (pboot_spi) CS stays high at least CS_HIGH' clocks
   * - ``p_boot_flags``
     - (pboot_seq) at most one of busy, done, fail; cause 0 unless fail
   * - ``p_reset_clean``
     - (top) in the clock after a reset edge CS is high, SCK, CYC and STB low

Bound checkers (``tests/boot/checkers/``), besides the properties: the family's
``pcom_wb_checker`` on the slave port; one response per accepted request; ``active`` never
on both clients; ``start`` only while ``idle``; ``tx_take`` only in data-out frames; words
popped only with ``valid``; the CRC folded exactly once per image word below the CRC word;
PROGRESS.WORDS equal to the pops; no buffer write by the command unit outside READ.

Status
------

The RTL of every unit and the top exists and follows this chapter. ``make lint-boot``
lints the top (Verilator ``-Wall``, slang) and ``make elab-boot`` elaborates it with
Yosys's ``read_slang`` and finds no latch, combinational loop, undriven or multiply driven
net, each at ADDR_W 12, 15 and 18. ``flow/boot/`` holds the layout settings (ADDR_W 18,
400 MHz, corners WC and BC, on every port a latest arrival of 500 ps and an earliest of
0 ps at the inputs and -30 ps at the outputs, as pundit_calc's) and ``make pnr-boot`` runs
them and passes only on the figures it reads from the finished run; it has not been run on
the current RTL. ``make test-boot`` runs the tests of `Verification plan`_
and measures the boot-time figures against the formula: for the calculator image (N = 105)
27,224 and 7,064 clocks single and quad at DIV 3, 6,827 and 1,787 at DIV 0, each with no
SCK pause inside the image. PROGRESS.RECORDS after a failed last write of a record is not
yet defined (the register map says "records written completely", the PAYLOAD row counts
the record at its last pop) and no test checks it.
