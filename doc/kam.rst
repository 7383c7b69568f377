pundit_kam: keep-alive constant memory
======================================

``pundit_kam`` is the constant (continuous) memory of a calculator: WORDS words of 64 bits
(sixteen BCD digits, or any bits) that stay while the calculator is switched off, on a
backup supply. It clears them when the backup supply first comes up, checks them when the
main supply returns, says so when the kept contents were lost, and protects every word with
a SEC-DED check byte (Hsiao (72,64)): single-bit errors are corrected, double-bit errors
detected. A background scrubber, error injection and a power-fail lock complete it. It is a
companion block of pundit_calc and follows the family's conventions (see *Companion blocks:
shared conventions and cells*); its files are under ``rtl/kam/``, listed in
``rtl/kam/files.f``, and the package ``pkam_pkg`` holds every constant named here.

Supplies and resets
-------------------

::

   backup cell ──► backup supervisor ──► por_i        main supply ──► main supervisor ──► rst_i
        │                                                   │                     └─────► pwr_fail_i
        ▼                                                   ▼
   backup rail: the storage (pkam_store)            main rail: everything else

The storage sits on the backup rail and keeps its contents while the main supply is off;
every other flop is on the main rail and loses its state with it. The present storage is
flops and the block has one rail; the wrapper ``pkam_store`` is where a retention macro on
its own rail would go. Both resets are synchronous and active high; ``pwr_fail_i`` is
asynchronous.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - input
     - comes from
     - means, and what the block does
   * - por_i
     - the backup supply's supervisor
     - cold start: the backup supply itself was lost, so the storage holds nothing. Resets
       every flop outside the storage and starts the clear; STATUS.CONTENTS = COLD
   * - rst_i
     - the main supply's supervisor
     - warm start: the main supply returned while the backup held the storage. Resets
       every flop outside the storage and starts the check; STATUS.CONTENTS = KEPT
   * - both high
     - \-
     - cold start, as ``por_i`` alone
   * - pwr_fail_i
     - the main supply's supervisor
     - early warning that the main supply is going: POWER_FAIL cause at once, the write
       lock after the grace time

Both resets clear the same flops, because a warm start follows a loss of the main rail
that took their state anyway; they differ only in the sequence they start. Neither writes
the storage: no storage write happens at an edge with ``por_i`` or ``rst_i`` high. A
reset held for several clocks holds the reset state; the sequence starts at the first
edge with both low. Below, R is the last edge with a reset high.

Block diagram
-------------

::

   Wishbone ─► pcom_wb_front ─reg_if─► pkam_regs ──────────────────────────────────► irq_o
                                        │   ▲ scrub_if (interval, verdicts)   ▲ pf_if (grace, events)
                                host_if │   └────────── pkam_scrub            └────── pkam_pfmon ◄─ pwr_fail_i
                                        ▼                  ▲ scrub_if (run, grant)       │ pcalc_sync2,
   por_i, rst_i ─────────────────► pkam_ctrl ◄─────────────┘                             │ grace timer
                                    clear, check, READY, LOCKED ◄────pf_if (lock_set)────┘
                                    port arbiter, write-data choice
                          enc_if    │          store_if
              pkam_enc ◄────────────┴──────────────► pkam_store ─store_if─► pkam_dec ─dec_if─► ctrl, regs, scrub
              64 → 72, XOR trees              (WORDS+1) x 72 flops        syndrome, correct, detect

Parameters
----------

====== ======= =========== ==========================================
name   default legal range meaning
====== ======= =========== ==========================================
WORDS  32      8 .. 64     64-bit words the host can store
====== ======= =========== ==========================================

Elaboration fails (``$fatal``) outside the range.

Top-level ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - port
     - dir
     - meaning
   * - clk_i
     - in
     - the clock
   * - por_i
     - in
     - cold reset, synchronous, active high
   * - rst_i
     - in
     - warm reset, synchronous, active high
   * - pwr_fail_i
     - in
     - main-supply warning, active high, asynchronous
   * - wb_adr_i[11:2], wb_sel_i[3:0], wb_cyc_i, wb_stb_i, wb_we_i, wb_dat_i[31:0]
     - in
     - Wishbone B4 classic slave inputs
   * - wb_dat_o[31:0], wb_ack_o, wb_err_o
     - out
     - Wishbone responses, one wait state
   * - irq_o
     - out
     - level: a cause is set and enabled

Every output is driven from a flop.

Units and interfaces
--------------------

The top forms ``reset = por_i | rst_i`` and gives it to every unit as ``rst_i``; only
the controller also sees ``por_i``.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - unit
     - file
     - role and ports besides ``clk_i``, ``rst_i``
   * - pundit_kam
     - rtl/kam/pundit_kam.sv
     - top: parameter WORDS, flat ports, the range check, ``reset``, instances and
       interfaces
   * - pcom_wb_front
     - rtl/common/pcom_wb_front.sv
     - the family's Wishbone front end: the ``wb_*`` ports, ``pcom_reg_if.front``
   * - pkam_regs
     - rtl/kam/pkam_regs.sv
     - parameter WORDS; address decode, refusal rules, CSRs, the staged low half, the read
       capture, the injection register, counters, causes, ``irq_o``;
       ``pcom_reg_if.regs``, ``pkam_host_if.regs``, ``pkam_dec_if.user``,
       ``pkam_scrub_if.regs``, ``pkam_pf_if.regs``, ``irq_o``
   * - pkam_ctrl
     - rtl/kam/pkam_ctrl.sv
     - parameter WORDS, input ``por_i``; controller state, step counter, check verdict,
       CONTENTS, the storage port arbiter and write-data choice; ``pkam_host_if.ctrl``,
       ``pkam_store_if.ctrl``, ``pkam_enc_if.ctrl``, ``pkam_dec_if.user``,
       ``pkam_scrub_if.ctrl``, ``pkam_pf_if.ctrl``
   * - pkam_store
     - rtl/kam/pkam_store.sv
     - parameter WORDS; the storage wrapper: WORDS+1 entries of 72 bits in flops, not
       reset, one combinational read port, one write port; ``pkam_store_if.store``
   * - pkam_enc
     - rtl/kam/pkam_enc.sv
     - combinational (no clock, no reset): the eight check-bit XOR trees;
       ``pkam_enc_if.enc``
   * - pkam_dec
     - rtl/kam/pkam_dec.sv
     - combinational: syndrome trees, column match, correction, verdict;
       ``pkam_store_if.dec``, ``pkam_dec_if.dec``
   * - pkam_scrub
     - rtl/kam/pkam_scrub.sv
     - parameter WORDS; interval counter, due flag, scrub pointer, scrub verdicts;
       ``pkam_scrub_if.scrub``, ``pkam_dec_if.user``
   * - pkam_pfmon
     - rtl/kam/pkam_pfmon.sv
     - input ``pwr_fail_i``; the ``pcalc_sync2`` instance, the previous-sample flop, the
       monitor state, the grace counter; ``pkam_pf_if.pfmon``
   * - pcalc_sync2
     - rtl/pcalc_sync2.sv
     - the shared two-flop synchronizer, WIDTH 1, reset value 0, inside ``pkam_pfmon``

Every interface also has a ``monitor`` modport (all inputs) for the bound checkers.
``pcom_reg_if`` is described in the family chapter. No interface has parameters: entry
indices are ENTRY_IDX_W = 7 bits (0 .. 64), host word indices 6 bits.

.. list-table:: pkam_store_if (modports ctrl, store, dec, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - rd_idx[6:0]
     - ctrl
     - entry read this clock
   * - rd_code
     - store
     - ``code_t``: entry ``rd_idx``, combinational; 0 for an index above WORDS
   * - we
     - ctrl
     - write ``wr_code`` into entry ``wr_idx`` at the edge that ends this clock; low in
       every clock with ``reset`` high
   * - wr_idx[6:0], wr_code
     - ctrl
     - entry and ``code_t`` written; a write above WORDS is dropped

.. list-table:: pkam_enc_if (modports ctrl, enc, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - data
     - ctrl
     - ``data_t`` to encode: commit data, 0 or SIGNATURE
   * - code
     - enc
     - ``code_t``: ``data`` with its eight check bits, combinational

.. list-table:: pkam_dec_if (modports dec, user, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - syndrome[7:0]
     - dec
     - stored check bits XOR the check bits recomputed from the stored data
   * - single
     - dec
     - the syndrome is one column of H: exactly one bit in error, corrected
   * - uncorr
     - dec
     - the syndrome is non-zero and no column: uncorrectable
   * - data
     - dec
     - ``data_t``: the stored data, with the bit in error flipped when ``single``
   * - code
     - dec
     - ``code_t``: the stored codeword, with the bit in error flipped when ``single``

.. list-table:: pkam_host_if (modports regs, ctrl, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - host_sel
     - regs
     - ``req`` with an address in the memory window: in READY and LOCKED the host has the
       read port this clock
   * - host_idx[6:0]
     - regs
     - the addressed word k
   * - commit
     - regs
     - write the encoding of ``commit_data``, XOR ``inject_mask``, into entry ``host_idx``
       at the edge that ends this clock
   * - commit_data
     - regs
     - ``data_t``: {high half from ``wdata``, staged low half}
   * - inject_mask
     - regs
     - ``code_t``: codeword bits flipped by this commit; 0 unless INJECT.ARM
   * - writeback
     - regs
     - write the decoder's ``code`` into entry ``host_idx`` at the edge that ends this
       clock (a corrected host read in READY)
   * - clear_req
     - regs
     - a CLEAR command is accepted at the edge that ends this clock
   * - state
     - ctrl
     - ``ctl_state_e``, STATUS.STATE
   * - contents
     - ctrl
     - ``contents_e``, STATUS.CONTENTS
   * - ready_set
     - ctrl
     - the controller enters READY at the edge that ends this clock: READY cause
   * - lost_set
     - ctrl
     - the check failed; MEMORY_LOST cause at the edge that ends this clock
   * - check_corr, check_uncorr
     - ctrl
     - the check's entry this clock is corrected, or uncorrectable: count at that edge

.. list-table:: pkam_scrub_if (modports regs, scrub, ctrl, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - interval[23:0]
     - regs
     - SCRUB.INTERVAL
   * - restart
     - regs
     - a SCRUB write is accepted at the edge that ends this clock
   * - run
     - ctrl
     - the controller is READY: the interval counter runs
   * - grant
     - ctrl
     - ``run & due & ~host_sel``: the scrubber has the port this clock
   * - due
     - scrub
     - a scrub is due
   * - idx[6:0]
     - scrub
     - the entry scrubbed next, STATUS.SCRUB_PTR
   * - corr, uncorr
     - scrub
     - ``grant`` and the verdict is single, or uncorrectable: count and cause at that edge

.. list-table:: pkam_pf_if (modports pfmon, regs, ctrl, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - grace[23:0]
     - regs
     - GRACE.GRACE
   * - pf_level
     - pfmon
     - the synchronized ``pwr_fail_i``, STATUS.PF
   * - pf_rise
     - pfmon
     - the synchronized warning rose: POWER_FAIL cause at the edge that ends this clock
   * - warned
     - pfmon
     - a warning was seen since reset (grace running or locked), STATUS.WARNED
   * - lock_set
     - pfmon
     - the grace time is over: the controller enters LOCKED and the LOCKED cause sets at
       the edge that ends this clock

Storage and signature
---------------------

The storage holds WORDS+1 entries of 72 bits. Entry k < WORDS is the host's word k; entry
WORDS holds the signature and is not in the host's map. Each entry is a codeword
``code_t``: data bits d63..d0 in bits 63..0 and check bits c7..c0 in bits 71..64, so
codeword bit 64+j is c\ :sub:`j`.

The signature is SIGNATURE = ``0x4B41_4D5F_5349_4731`` ("KAM_SIG1" in ASCII), stored with
its check byte ``0x9F``. The clear writes it last, after invalidating it first, so an
interrupted clear never leaves a valid signature over partly cleared data. The check
accepts it when entry WORDS decodes clean or single (corrected) to exactly SIGNATURE. A
lost backup rail leaves random contents, a stuck storage all zeros (a valid codeword of
data 0) or all ones (uncorrectable, syndrome ``0xFF``); each fails the signature.

Test access: the storage array is ``pundit_kam.u_store.entries``, a packed
``code_t [WORDS:0]`` (packed, so synthesis keeps it as flops and infers no memory): entry k
is bits 72k+71 .. 72k. It carries a ``verilator public_flat_rw`` comment, so a C++ bench
reads and flips its bits between edges as ``rootp->pundit_kam__DOT__u_store__DOT__entries``
(from ``Vpundit_kam___024root.h``), 32-bit words, word w holding bits 32w+31 .. 32w. The
product has no port for it, and synthesis ignores the comment.

SEC-DED code
------------

A Hsiao (72,64) code: every column of H has odd weight, the eight check-bit columns weight
1, the 64 data columns weight 3 (all 56 of them) then weight 5 (eight of them), and every
row of H holds 26 data bits. Data column i for i < 56 is the i-th three-row set {a, b, c},
a < b < c, in lexicographic order ({0,1,2}, {0,1,3}, .. {5,6,7}); column 56 + i is the
five rows {i, i+1, .. i+4} modulo 8. Encoding, for check bit j (the mask is
``ECC_ROW_MASK[j]`` in the package, bit i set for data bit i):

.. list-table:: check-bit equations
   :header-rows: 1
   :widths: 8 12 80

   * - c\ :sub:`j`
     - mask
     - data bits i whose XOR is c\ :sub:`j`
   * - c0
     - ``F100_0000_001F_FFFF``
     - 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 56, 60, 61, 62, 63
   * - c1
     - ``E300_000F_FFE0_003F``
     - 0, 1, 2, 3, 4, 5, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 56, 57, 61, 62, 63
   * - c2
     - ``C700_3FF0_03E0_07C1``
     - 0, 6, 7, 8, 9, 10, 21, 22, 23, 24, 25, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 56, 57, 58, 62, 63
   * - c3
     - ``8F0F_C0F0_3C20_7842``
     - 1, 6, 11, 12, 13, 14, 21, 26, 27, 28, 29, 36, 37, 38, 39, 46, 47, 48, 49, 50, 51, 56, 57, 58, 59, 63
   * - c4
     - ``1F71_C711_C443_8884``
     - 2, 7, 11, 15, 16, 17, 22, 26, 30, 31, 32, 36, 40, 41, 42, 46, 47, 48, 52, 53, 54, 56, 57, 58, 59, 60
   * - c5
     - ``3EB6_5926_488C_9108``
     - 3, 8, 12, 15, 18, 19, 23, 27, 30, 33, 34, 37, 40, 43, 44, 46, 49, 50, 52, 53, 55, 57, 58, 59, 60, 61
   * - c6
     - ``7CDA_AA4A_9115_2210``
     - 4, 9, 13, 16, 18, 20, 24, 28, 31, 33, 35, 38, 41, 43, 45, 47, 49, 51, 52, 54, 55, 58, 59, 60, 61, 62
   * - c7
     - ``F8ED_348D_221A_4420``
     - 5, 10, 14, 17, 19, 20, 25, 29, 32, 34, 35, 39, 42, 44, 45, 48, 50, 51, 53, 54, 55, 59, 60, 61, 62, 63

The syndrome is s = c (stored) XOR c (recomputed from the stored data), bit j from
equation j, so s is the XOR of the columns of the flipped bits. The decoder's verdict:

=================================== ================ ==============================================
syndrome                            verdict          ``data``, ``code``
=================================== ================ ==============================================
0                                   clean            as stored
equal to the column of bit b        single           bit b flipped (a check bit: data as stored)
any other value                     uncorr           as stored (not used)
=================================== ================ ==============================================

Every double-bit error gives a non-zero syndrome of even weight, so it is never taken for a
single; three or more errors may be. Columns, as syndromes in hex (bit j of the syndrome is
row j); d\ :sub:`i` is codeword bit i, c\ :sub:`j` codeword bit 64+j:

===== ===== ===== ===== ===== ===== ===== =====
bit   syn   bit   syn   bit   syn   bit   syn
===== ===== ===== ===== ===== ===== ===== =====
d0    07    d18   61    d36   1C    d54   D0
d1    0B    d19   A1    d37   2C    d55   E0
d2    13    d20   C1    d38   4C    d56   1F
d3    23    d21   0E    d39   8C    d57   3E
d4    43    d22   16    d40   34    d58   7C
d5    83    d23   26    d41   54    d59   F8
d6    0D    d24   46    d42   94    d60   F1
d7    15    d25   86    d43   64    d61   E3
d8    25    d26   1A    d44   A4    d62   C7
d9    45    d27   2A    d45   C4    d63   8F
d10   85    d28   4A    d46   38    c0    01
d11   19    d29   8A    d47   58    c1    02
d12   29    d30   32    d48   98    c2    04
d13   49    d31   52    d49   68    c3    08
d14   89    d32   92    d50   A8    c4    10
d15   31    d33   62    d51   C8    c5    20
d16   51    d34   A2    d52   70    c6    40
d17   91    d35   C2    d53   B0    c7    80
===== ===== ===== ===== ===== ===== ===== =====

Examples, to check an encoder against:

========================= ===========
data                      check byte
========================= ===========
``0000_0000_0000_0000``   ``00``
``0000_0000_0000_0001``   ``07``
``0123_4567_89AB_CDEF``   ``24``
``FFFF_FFFF_FFFF_FFFF``   ``00``
``4B41_4D5F_5349_4731``   ``9F``
========================= ===========

The encoder and the decoder are XOR trees (reduction XOR over masked data), combinational.
A storage read, the decoding, the correction and the response or the write-back happen
within the one clock of the read; a commit's encoding within the clock of the commit.

Controller
----------

::

            por_i                                   rst_i alone
              │                                          │
              ▼                                          ▼
         ┌─────────┐    check failed: MEMORY_LOST   ┌─────────┐
    ┌───►│  CLEAR  │◄───────────────────────────────│  CHECK  │
    │    │ WORDS+2 │                                │ WORDS+1 │
    │    └────┬────┘                                └────┬────┘
    │         │ done: READY cause                        │ passed: READY cause
    │         ▼                                          │
    │    ┌─────────┐                                     │
    └────│  READY  │◄────────────────────────────────────┘
  CLEAR  └────┬────┘   host access, scrubber
  command     │ lock_set
              ▼
         ┌─────────┐
         │ LOCKED  │◄── lock_set from CLEAR and CHECK too
         └─────────┘    reads only; left only by por_i or rst_i

The controller owns the storage ports in CLEAR and CHECK and walks the entries at one per
clock with a step counter that is 0 on entering either state: step s runs in the s-th clock
after the edge that entered the state, counting from 0.

.. list-table:: clear: WORDS+2 clocks, one write per clock
   :header-rows: 1
   :widths: 20 30 50

   * - step s
     - entry written
     - codeword
   * - 0
     - WORDS (signature)
     - ZERO_CODE: invalidates the signature first
   * - 1 .. WORDS
     - s - 1
     - ZERO_CODE (data 0, check 0)
   * - WORDS+1
     - WORDS
     - SIGNATURE_CODE; READY from the edge that ends this clock

.. list-table:: check: WORDS+1 clocks, one read (and if need be one write) per clock
   :header-rows: 1
   :widths: 20 30 50

   * - step s
     - entry read
     - action at the edge that ends the clock
   * - 0 .. WORDS-1
     - s
     - single: the corrected codeword is written back, CHECK_CORR + 1; uncorr: UNCORR + 1,
       the check has failed
   * - WORDS
     - WORDS (signature)
     - as above, and the check fails unless the verdict is clean or single with data
       SIGNATURE; then failed: CLEAR, MEMORY_LOST cause, CONTENTS = LOST; passed: READY,
       READY cause

The check always walks every entry, whatever it finds, so its length is fixed. An
uncorrectable word is left as it is; the clear that follows overwrites it. With E the
edge that starts a sequence (R for the reset sequences):

======================== ===================== ============================ ===================
start                    READY from edge       first served memory access   WORDS = 32
======================== ===================== ============================ ===================
cold (``por_i``)         R + WORDS + 2         accepted at R + WORDS + 3    R + 35
warm, check passes       R + WORDS + 1         accepted at R + WORDS + 2    R + 34
warm, check fails        R + 2*WORDS + 3       accepted at R + 2*WORDS + 4  R + 68
CLEAR accepted at E      E + WORDS + 2         accepted at E + WORDS + 3    E + 35
======================== ===================== ============================ ===================

While the controller is in CLEAR or CHECK every memory-window access answers ERR and the
CSRs answer as always; STATUS.STATE shows CLEAR or CHECK, and a read of it accepted at
edge A shows the state of the clock before A. The READY cause marks the end of either
sequence.

A lock (``lock_set``) at edge L moves the controller to LOCKED from any state. The clock
before L is an ordinary clock of its state: its write lands at L and its counts count; only
the next state is LOCKED instead, and neither READY nor MEMORY_LOST sets at L. A clear cut
short leaves the signature invalid, so the next warm start finds MEMORY_LOST; a check cut
short leaves the memory for the next warm start to check again.

Host access
-----------

Address map, byte addresses in the 4 KiB window:

=============== =========================================== ===================================
address         what                                        access
=============== =========================================== ===================================
0x000 + 8k      word k, low half (bits 31..0), k < WORDS     R/W, rules below
0x004 + 8k      word k, high half (bits 63..32), k < WORDS   R/W, rules below
0x000 .. 0x1FC  with k >= WORDS                             ERR
0x200 .. 0x7FC  unmapped                                    ERR
0x800 .. 0x81C  control and status registers                always reachable
0x820 .. 0xFFC  unmapped                                    ERR
=============== =========================================== ===================================

The memory window is 0x000 .. 0x1FF (byte-address bits 11:9 zero): bit 2 selects the half,
bits 8:3 are k. Every memory-window access needs ``wb_sel_i = 1111``, reads included.

Writes: a 64-bit word is written as two transfers, low half first.

* A low-half write of word k stages it: STAGED = 1, STAGED_WORD = k, the low half kept. The
  storage does not change. A later low-half write, to any word, replaces the staged half.
* A high-half write of word k with a half staged for k commits: entry k gets the encoding
  of {high half, staged low half}, XOR the injection mask, at the accepting edge, in one
  write. STAGED clears at that edge.
* A high-half write with nothing staged, or with the half staged for another word, answers
  ERR and changes nothing (the staged half stays).
* The staged half is discarded by a commit, by a reset and by an accepted CLEAR, and by
  nothing else; reads, CSR accesses and refused transfers leave it.

A commit is one write at one edge, so no commit tears: a reset or the lock between the two
halves leaves the old word (the reset discards the staged half; after the lock the high
half is refused), and a commit accepted at the lock edge L itself lands whole at L.

Reads: the host reads the low half first.

* A low-half read of word k reads entry k through the decoder. Clean or single: ACK with
  bits 31..0 of the corrected data, and the capture loads word k's whole corrected data
  (the capture now holds word k). Single also counts READ_CORR + 1, sets CORRECTED and,
  in READY, writes the corrected codeword back to entry k at the accepting edge (not in
  LOCKED).
* A high-half read of word k with the capture holding word k answers bits 63..32 of the
  capture, ACK, whatever the storage holds now; the storage is not consulted.
* A high-half read of word k with the capture empty or holding another word reads entry k
  as a low-half read does (correction, count, cause, write-back) and answers bits 63..32,
  but leaves the capture as it is.
* An uncorrectable entry answers ERR, sets UNCORRECTABLE and counts UNCORR + 1; the
  capture and the storage are unchanged. This is the one ERR with a side effect, and only
  when no other refusal applies.
* The capture is a snapshot: it changes only with a low-half read and is emptied by a
  reset and an accepted CLEAR. A commit to the captured word does not change it.

To repair an uncorrectable word the host writes it again.

.. list-table:: a 64-bit write of word k
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - clock
     - n
     - n+1
     - n+2
     - n+3
     - n+4
   * - ``req``
     - 1 (low, write)
     - 0
     - 1 (high, write)
     - 0
     - \-
   * - ``wb_ack_o``
     - 0
     - 1
     - 0
     - 1
     - 0
   * - STAGED
     - 0
     - 1
     - 1
     - 0
     - 0
   * - entry k
     - old
     - old
     - old
     - new
     - new

The low half is staged at the edge that ends clock n, the word committed at the edge that
ends clock n+2, in one write.

Storage port
------------

One read port, one write port. In CLEAR and CHECK the controller has them. In READY and
LOCKED the host has the read port in every clock in which ``req`` is high with a
memory-window address (``host_sel``), refused or not, whichever half and direction; in
every other clock the scrubber may have it. When a host access and a due scrub meet in one
clock the host wins and the scrub waits a clock. At most one write lands per edge.

Scrubber
--------

SCRUB.INTERVAL = I clocks per scrubbed entry, 1 .. 16,777,215; 0 turns the scrubber off
(the reset value). The scrubber runs only in READY; it walks entries 0 .. WORDS (the
signature included) and wraps, one entry per scrub. Its pointer (STATUS.SCRUB_PTR) is
reset to 0 by a reset only.

* An interval counter counts clocks in READY: it is held at 0 outside READY, while I = 0,
  and at the accepting edge of a SCRUB write (restart), which also cancels a due scrub.
  Otherwise at each edge it counts 0 .. I-1 and wraps; the edge at which it wraps from
  I-1 makes a scrub due.
* A scrub is done in a clock in which one is due and the host does not have the port
  (``grant``): the scrubber reads its entry; single: the corrected codeword is written
  back at the edge that ends the clock, SCRUB_CORR + 1, SCRUB_CORRECTED; uncorr: no write,
  UNCORR + 1, SCRUB_UNCORRECTABLE. The pointer advances and the due flag clears at that
  edge (unless a new wrap sets it at the same edge).
* A wrap that finds a scrub still due merges with it.

Entering READY, or writing SCRUB, at edge X with I > 0 and no host traffic: the n-th scrub
lands at edge X + n*I + 1 (n = 1, 2, ..). A host access in the clock a scrub wants moves
that scrub one clock later; the wraps stay on their grid.

Error injection
---------------

INJECT arms a one-shot fault for field tests. BIT0 and BIT1 are codeword bit positions,
0 .. 71 (0 .. 63 data, 64 + j check bit c\ :sub:`j`); DOUBLE = 0 flips BIT0 only, 1 flips
BIT0 and BIT1 (which must differ). With ARM = 1 the next commit stores its codeword with
those bits inverted, and ARM clears at that commit's edge. Only host commits take the
injection: the clear, the check, the scrubber and read write-backs never do. A write with
ARM = 0 disarms. Nothing else changes ARM but a reset. A write with BIT0 > 71, or
DOUBLE = 1 and (BIT1 > 71 or BIT1 = BIT0), is refused.

Power fail
----------

``pwr_fail_i`` enters through ``pcalc_sync2`` (two flops); a third flop holds the previous
synchronized sample. The warning is latched: once seen, the lock follows after the grace
time even if ``pwr_fail_i`` falls again, and only a reset ends it. No glitch filter: the
supervisor gives a clean level. Drawn for G >= 2:

::

   edge          E0         E0+1       T = E0+2         T+1        L = T+G         L+1
   pwr_fail_i    1 (first sampled high at E0)
   sync stages   1st = 1    2nd = 1
   pf_rise                  1 in this clock
   POWER_FAIL                          set; WARNED      irq_o
   monitor                             GRACE, G loaded             LOCKED          irq_o
   writes        served     served     served           served     last served     ERR from here

* T = E0 + 2, where E0 is the first edge that samples ``pwr_fail_i`` high (a reset edge
  does not count: the synchronizer is reset). POWER_FAIL sets at T, at every later rise of
  the synchronized level too; WARNED from T.
* G is GRACE.GRACE in the clock before T, in clocks; the lock edge is L = T + G (G = 0:
  L = T). A GRACE write after T does not move L. After reset G = 4,000 (10 us at 400 MHz);
  the most is 16,777,215 (41.9 ms).
* At L the controller enters LOCKED and the LOCKED cause sets. Memory writes accepted at L
  or earlier are served (a commit at L lands at L); from L + 1 on every memory write and
  every CLEAR answers ERR. A CLEAR whose accepting edge is L is refused too, since it
  could not run.
* In LOCKED no storage write happens at all: reads are served with correction on the fly,
  counts and causes, but no write-back; the scrubber is stopped.

Register map
------------

Byte addresses; every register is one 32-bit word. Fields not listed read 0 and are
ignored on write.

.. list-table::
   :header-rows: 1
   :widths: 10 12 8 14 10 46

   * - address
     - register
     - bits
     - field
     - access
     - meaning, reset value
   * - 0x800
     - STATUS
     - 1:0
     - STATE
     - R
     - controller: 0 CLEAR, 1 CHECK, 2 READY, 3 LOCKED; 0 after ``por_i``, 1 after
       ``rst_i`` alone
   * -
     -
     - 3:2
     - CONTENTS
     - R
     - 0 COLD (set by ``por_i``), 1 KEPT (set by ``rst_i`` alone), 2 LOST (set when the
       check fails), 3 CLEARED (set when a CLEAR is accepted)
   * -
     -
     - 4
     - PF
     - R
     - the synchronized ``pwr_fail_i``; 0
   * -
     -
     - 5
     - WARNED
     - R
     - a warning was seen since reset; 0
   * -
     -
     - 6
     - STAGED
     - R
     - a low half is staged; 0
   * -
     -
     - 13:8
     - STAGED_WORD
     - R
     - the word it belongs to; 0
   * -
     -
     - 22:16
     - SCRUB_PTR
     - R
     - the entry scrubbed next, 0 .. WORDS; 0
   * -
     -
     - 30:24
     - WORDS
     - R
     - the WORDS parameter
   * - 0x804
     - COMMAND
     - 0
     - CLEAR
     - W
     - 1: run the clear; only in READY; reads 0
   * -
     -
     - 1
     - COUNT_CLEAR
     - W
     - 1: zero the four counters; reads 0
   * - 0x808
     - IRQ_EN
     - 7:0
     - IRQ_EN
     - R/W
     - per-cause enable, bits as IRQ_CAUSE; 0
   * - 0x80C
     - IRQ_CAUSE
     - 0
     - READY
     - R/W1C
     - the controller entered READY; 0
   * -
     -
     - 1
     - MEMORY_LOST
     - R/W1C
     - the warm-start check failed and the clear started; 0
   * -
     -
     - 2
     - CORRECTED
     - R/W1C
     - a host read corrected a word; 0
   * -
     -
     - 3
     - UNCORRECTABLE
     - R/W1C
     - a host read found an uncorrectable word; 0
   * -
     -
     - 4
     - SCRUB_CORRECTED
     - R/W1C
     - a scrub corrected an entry; 0
   * -
     -
     - 5
     - SCRUB_UNCORRECTABLE
     - R/W1C
     - a scrub found an uncorrectable entry; 0
   * -
     -
     - 6
     - POWER_FAIL
     - R/W1C
     - the synchronized warning rose; 0
   * -
     -
     - 7
     - LOCKED
     - R/W1C
     - the grace time ran out, writes are locked; 0
   * - 0x810
     - COUNTS
     - 7:0
     - CHECK_CORR
     - R
     - entries corrected by the check; 0
   * -
     -
     - 15:8
     - READ_CORR
     - R
     - words corrected by host reads; 0
   * -
     -
     - 23:16
     - SCRUB_CORR
     - R
     - entries corrected by the scrubber; 0
   * -
     -
     - 31:24
     - UNCORR
     - R
     - uncorrectable entries found by the check, host reads and the scrubber; 0
   * - 0x814
     - SCRUB
     - 23:0
     - INTERVAL
     - R/W
     - clocks per scrubbed entry, 0 off; a write restarts the interval; 0
   * - 0x818
     - GRACE
     - 23:0
     - GRACE
     - R/W
     - clocks from the power-fail cause to the lock; 4,000
   * - 0x81C
     - INJECT
     - 6:0
     - BIT0
     - R/W
     - first codeword bit to flip, 0 .. 71; 0
   * -
     -
     - 14:8
     - BIT1
     - R/W
     - second bit, with DOUBLE; 0
   * -
     -
     - 16
     - ARM
     - R/W
     - armed for the next commit, self-clearing; 0
   * -
     -
     - 17
     - DOUBLE
     - R/W
     - flip two bits; 0

The counters are 8 bits each and saturate at 255. Each counts at most one event per edge
(the check, host reads and scrubs never meet in one clock). COUNT_CLEAR zeroes them at its
accepting edge; an event at that same edge leaves its counter at 1. A read of a register
returns its value in the accepting clock.

Reset words at WORDS = 32: STATUS ``0x2000_0000`` after ``por_i``, ``0x2000_0005`` after
``rst_i`` alone; COMMAND 0, IRQ_EN 0, IRQ_CAUSE 0, COUNTS 0, SCRUB 0, GRACE
``0x0000_0FA0``, INJECT 0.

Refused accesses
----------------

ERR answers, with no side effect (apart from the uncorrectable read):

* any address not in the map: 0x200 .. 0x7FC, 0x820 .. 0xFFC, and words k >= WORDS of the
  memory window;
* a memory-window read or write whose ``wb_sel_i`` is not 1111;
* any memory-window access while the controller is in CLEAR or CHECK;
* a memory-window write in LOCKED;
* a high-half write with no low half staged for the same word;
* a memory read whose entry is uncorrectable (sets UNCORRECTABLE, UNCORR + 1);
* a CSR write whose ``wb_sel_i`` is not 1111 (CSR reads ignore ``wb_sel_i``);
* a write to STATUS or COUNTS (read-only);
* a COMMAND write with CLEAR = 1 unless the controller is READY and ``lock_set`` is low,
  both in the accepting clock (the whole write is refused, COUNT_CLEAR too);
* an INJECT write with BIT0 > 71, or with DOUBLE = 1 and BIT1 > 71 or BIT1 = BIT0.

Conditions are those of the accepting clock. Everything else answers ACK; an ERR or a write
loads ``wb_dat_o`` with 0. A transfer whose accepting edge has ``por_i`` or ``rst_i`` high
has no effect and no response; the master's held strobe is taken at the first edge after
the reset.

Interrupts
----------

Eight causes, bits as IRQ_CAUSE, following the family's convention: sticky, set at the
edge of their event, cleared by writing 1 to their bit; a set at the same edge as a clear
wins. ``irq_o`` loads at every edge OR over (IRQ_CAUSE AND IRQ_EN) as they were before
that edge: it rises one clock after a cause sets or its enable is written, and falls one
clock after the clear.

Reset state
-----------

An edge with ``por_i`` or ``rst_i`` high puts the block in this state, and holds it while
either stays high:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - state
     - after reset
   * - outputs
     - ``wb_ack_o``, ``wb_err_o``, ``wb_dat_o``, ``irq_o`` all 0
   * - storage
     - unchanged: no write at a reset edge
   * - controller
     - ``por_i`` high: CLEAR, step 0, CONTENTS COLD; ``rst_i`` alone: CHECK, step 0,
       CONTENTS KEPT; check verdict "not failed"
   * - registers
     - IRQ_EN, IRQ_CAUSE, COUNTS, SCRUB and INJECT 0 (disarmed), GRACE 4,000
   * - staging, capture
     - empty (STAGED 0, STAGED_WORD 0; capture empty, word 0, data 0)
   * - scrubber
     - interval counter 0, nothing due, pointer 0
   * - power-fail monitor
     - synchronizer flops 0, previous sample 0, WATCH, grace counter 0

Cycle model
-----------

The reference model can follow these rules clock by clock. Values on the right are those
of the clock before the edge; everything updates at the edge together. ``reset`` is
``por_i | rst_i``; at an edge with ``reset`` high only the reset state above applies.

::

   port owner   = CLEAR or CHECK: controller, entry e(step)
                  READY or LOCKED and host_sel: host, entry k
                  otherwise: scrubber, entry ptr
   v, dv, dc    = verdict (clean, single, uncorr), corrected data, corrected codeword of
                  the entry the port reads

   controller:
     CLEAR:  write e(step) with z(step)              e, z from the clear table
             if step == WORDS+1: next READY, READY cause   else step <= step + 1
     CHECK:  if v == single: write dc to entry step; CHECK_CORR += 1
             if v == uncorr: UNCORR += 1; failed <= 1
             if step < WORDS: step <= step + 1
             else: bad = failed | v == uncorr | dv != SIGNATURE; step <= 0; failed <= 0
                   bad: next CLEAR, MEMORY_LOST cause, CONTENTS <= LOST
                   else: next READY, READY cause
     READY:  CLEAR accepted: next CLEAR, step <= 0, CONTENTS <= CLEARED,
                             STAGED <= 0, capture emptied
     LOCKED: nothing
     lock_set: next LOCKED instead (writes and counts above stand; no READY or
               MEMORY_LOST cause, CONTENTS unchanged)

   host transfer accepted and not refused (k word, h half):
     low write:   STAGED <= 1; STAGED_WORD <= k; low <= wdata
     high write:  write entry k with enc({wdata, low}) ^ mask; STAGED <= 0; ARM <= 0
                  mask = ARM ? bit BIT0 | (DOUBLE ? bit BIT1 : 0) : 0
     low read:    rdata = dv[31:0]; capture <= (word k, dv)
     high read:   capture holds k: rdata = capture[63:32]
                  else: rdata = dv[63:32]
     either read from the storage with v == single:
                  CORRECTED cause; READ_CORR += 1; in READY write dc to entry k
   host memory read refused only because v == uncorr:
                  UNCORRECTABLE cause; UNCORR += 1

   scrubber (run = READY, I = SCRUB.INTERVAL):
     grant = run & due & !host_sel
     if !run | I == 0 | SCRUB write accepted: count <= 0; due <= 0
     else: wrap = count == I-1; count <= wrap ? 0 : count + 1; due <= wrap | due & !grant
     if grant: ptr <= ptr == WORDS ? 0 : ptr + 1
               v == single: write dc to entry ptr; SCRUB_CORR += 1; SCRUB_CORRECTED cause
               v == uncorr: UNCORR += 1; SCRUB_UNCORRECTABLE cause

   power-fail monitor:
     sync1 <= pwr_fail_i; sync2 <= sync1; prev <= sync2; pf_rise = sync2 & !prev
     pf_rise: POWER_FAIL cause
     WATCH:  pf_rise & GRACE == 0: lock_set; mon <= LOCKED
             pf_rise:              left <= GRACE; mon <= GRACE
     GRACE:  left == 1: lock_set; mon <= LOCKED     else left <= left - 1
     lock_set: LOCKED cause; controller to LOCKED
     WARNED = mon != WATCH

   counters: n <= COUNT_CLEAR accepted ? (event ? 1 : 0)
                                       : (event & n != 255 ? n + 1 : n)
   causes:   c <= c & !(IRQ_CAUSE write with this bit 1) | set
   irq_o     <= |(IRQ_CAUSE & IRQ_EN)

A write "in READY" means the state of the clock before the edge; every write lands at the
edge, as ``we`` high in that clock.

Verification plan
-----------------

A C++ Verilator harness at the ``pundit_kam`` top with a Wishbone bus-functional model
like pundit_calc's, drivers for ``por_i``, ``rst_i`` and ``pwr_fail_i`` (changed between
edges), backdoor access to the storage entries (to plant errors and read codewords), and a
reference model written from this chapter with its own encoder and decoder typed in from
the tables above; named seeds; random initial state; assertions on; WORDS = 8, 32 and 64.
The tests must check:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - group
     - checks
   * - code
     - encoder against the example table and the model for random data; every one of the
       72 single-bit errors corrected (data and codeword) with its syndrome; all 2,556
       double-bit errors of random words uncorrectable; all-zero and all-ones codewords
   * - cold start
     - from random storage contents: every entry ZERO_CODE and the signature entry
       SIGNATURE_CODE afterwards; READY exactly at R + WORDS + 2; memory accesses ERR up
       to R + WORDS + 2 and served from R + WORDS + 3; STATUS during and after; ``por_i``
       with ``rst_i``; ``por_i`` held several clocks
   * - warm start
     - clean memory kept (CONTENTS KEPT, READY at R + WORDS + 1); single-bit errors
       planted in words and in the signature corrected in place and counted; an
       uncorrectable word, a wrong signature, an uncorrectable signature: MEMORY_LOST,
       CONTENTS LOST, memory cleared, READY at R + 2*WORDS + 3; counts during a failed
       check
   * - host CLEAR
     - from READY: the clear, its length, CONTENTS CLEARED, staged half and capture
       discarded; refused in CLEAR, CHECK, LOCKED and at the lock edge
   * - 64-bit writes
     - low then high commits both halves with correct check bits in one edge; high
       without a staged low, or staged for another word: ERR, staged half kept; low
       overwrite; STAGED, STAGED_WORD; partial selects ERR; reset between the halves
       leaves the old word
   * - 64-bit reads
     - low then high consistent when the word is committed between them; high without a
       capture reads the storage; capture kept by a commit, emptied by CLEAR and reset;
       single-bit error corrected on the fly, counted, written back (READY) or not
       (LOCKED); uncorrectable: ERR, UNCORRECTABLE, UNCORR, nothing else changed
   * - scrubber
     - off at 0; scrub edges X + n*I + 1 for I = 1, 2 and random values; pointer wraps
       after WORDS; corrections and uncorrectable entries counted with their causes;
       host accesses delaying a scrub by one clock; a SCRUB write restarting the
       interval; stopped outside READY
   * - injection
     - one and two bits at every position class (data, check, BIT0 = 71); ARM clears at
       the commit; reads afterwards see single and uncorr as the model says; refused
       settings; no injection on clear, check, scrub or write-back
   * - power fail
     - POWER_FAIL at E0 + 2 and ``irq_o`` one clock later; lock at T + G for G = 0, 1 and
       random values; writes at L served, from L + 1 ERR; reads served in LOCKED; a
       warning that falls before L still locks; GRACE written after T ignored; lock in
       the middle of a clear (signature invalid, next warm start MEMORY_LOST) and of a
       check; only a reset leaves LOCKED
   * - registers
     - every reset word after ``por_i`` and after ``rst_i``; write and read back; unlisted
       bits 0; COMMAND reads 0; counters saturating at 255 and COUNT_CLEAR against a
       same-edge event
   * - refused accesses
     - each kind in the list: ERR, ``wb_dat_o`` 0, no change to storage, staging,
       capture, counters, causes or registers (the uncorrectable read's two changes only)
   * - bus
     - one ACK or ERR per transfer, one wait state, back-to-back block cycles, no response
       without CYC and STB, the cycle-abort rule, a transfer at a reset edge
   * - interrupts
     - every cause with its enable, write-one-to-clear, set winning over a same-edge
       clear, ``irq_o`` one clock after cause or enable
   * - reset in operation
     - ``rst_i`` and ``por_i`` at random clocks in every controller state, during the
       grace time and between write halves: reset state, then the right sequence

Bound checkers assert at every clock: no storage write with ``por_i`` or ``rst_i`` high
and none in LOCKED; at most one writer per edge; the host never has the port in CLEAR or
CHECK; ``grant`` never with ``host_sel``; ``single`` and ``uncorr`` never together; the
controller's step below WORDS+2; the state leaves LOCKED only through a reset; one
response per accepted request.

Verification
------------

``make test-kam`` builds one Verilator binary per WORDS = 8, 32 and 64 in
``$(BUILD)/kam/`` with every bound checker and the storage's test access, and runs every
test from random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``, a
named seed per test) with assertions on. Each test prints ``PASS kam.NAME WORDS=N`` or
``FAIL ...``; the run exits non-zero on any failure.

::

   named seed ─► Harness ──ports──► pundit_kam (+ bound checkers)
                   │  BFM, por_i / rst_i / pwr_fail_i drivers      │ u_store.entries
                   │                                               ▼
                   └──same inputs──► KamModel ──► compare every clock: wb_ack_o,
                                     (cycle model)   wb_err_o, wb_dat_o, irq_o and
                                                     every storage entry

The reference model (``tests/kam/kam_model.cpp``) follows the cycle model of this chapter
edge by edge; its Hsiao code (``kam_code.cpp``) is built from the construction rule of the
H matrix, not from the package. The bench copies the block's random initial storage into
the model before the first edge, so a cold or warm start from random contents is
predicted exactly.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - checks
   * - code_model
     - the model's code against the check-bit equations (data-bit lists and masks), the
       column syndromes and the examples typed in from this chapter; 2,000 random words;
       all 72 single and 2,556 double errors; all-zero and all-ones codewords
   * - code_block
     - every single-bit error of a stored word corrected on a host read and written back;
       every double-bit error answered ERR
   * - cold_start
     - from random storage: STATUS during the clear, memory ERR at R + WORDS + 2 and served
       at R + WORDS + 3, READY edge from ``irq_o``, every word zero, the signature entry;
       ``por_i`` with ``rst_i``; ``por_i`` held
   * - warm_keep, warm_single_errors, warm_lost
     - data kept, READY at R + WORDS + 1; single errors in words and the signature corrected
       in place and counted; a double error, a wrong, uncorrectable, all-ones or zero
       signature, random storage: MEMORY_LOST, CONTENTS LOST, cleared, READY at
       R + 2*WORDS + 3, counts
   * - host_writes, host_reads, injection
     - staging, commit in one write, refused high halves, low overwrite; the capture, reads
       without it, corrections and write-back, uncorrectable reads; injection at data,
       check and bit 71, one and two bits, ARM clearing, refused settings
   * - refused_accesses
     - partial selects, unmapped addresses, words beyond WORDS, read-only registers, memory
       access during the clear and the check: ERR, every CSR and entry unchanged
   * - scrub_timing, scrub_rules
     - off at 0; scrub edges X + n*I + 1 for I = 1, 2 and a random interval, the pointer
       walking WORDS + 1 entries; a host read moving a scrub one clock; restart; counts and
       causes; no scrub in LOCKED
   * - power_fail_grace, power_fail_rules, power_fail_in_sequences
     - POWER_FAIL at E0 + 2; the lock at T + G for G = 0, 1, 2, random and 4,000, a commit
       accepted at L served and one at L + 1 refused; reads served in LOCKED; an early fall;
       a GRACE write after T; a reset in the grace time; a lock in a check and in a clear
   * - registers, interrupts, bus
     - reset words after ``por_i`` and ``rst_i``, read-back and unlisted bits, READ_CORR
       saturating, COUNT_CLEAR against a same-edge scrub; causes, enables,
       write-one-to-clear; back-to-back transfers and dropped cycles
   * - reset_in_sequences, reset_in_write_pair
     - cold and warm resets in a clear, a check and between write halves; a strobe held
       across a reset taken at R + 1
   * - random_streams
     - three named seeds of 4,000 random operations (memory halves, CSRs, commands,
       injection, partial and unmapped accesses, planted errors, warnings, resets with held
       strobes)

Bound checkers (``tests/kam/checkers/``): storage writes only outside reset and LOCKED,
one writer per edge, host commits and write-backs only in READY, ``grant`` never with
``host_sel``, the scrubber only in READY, the clear and check walking their entries at
their fixed lengths, legal state changes, LOCKED left only by a reset, every written word a
codeword (after the injection mask), the decoder's verdict against its own syndrome, one
response per strobe at the ports; the family's ``pcom_wb_checker`` on the front end.

Measured at the ports (``irq_o`` and the bus) on the current RTL:

========================== ======== ========= =========
figure                     WORDS=8  WORDS=32  WORDS=64
========================== ======== ========= =========
clear, R to READY          10       34        66
check passed, R to READY   9        33        65
check failed, R to READY   19       67        131
POWER_FAIL after E0        2        2         2
grace time at reset        4,000    4,000     4,000
========================== ======== ========= =========

Three faults planted in a copy of the RTL were each caught: a wrong check-bit equation
(c3 with data bit 0 added: 20 of 21 tests fail), a commit on the low-half write (16
fail), the grace time one clock short (4 fail). Not run: coverage, formal proofs and
mutants for this block.

Physical
--------

``make pnr-kam`` takes the block through the stock OpenROAD flow scripts on ASAP7 with
``flow/kam/config.mk`` and ``flow/kam/constraint.sdc``, in ``$(BUILD)/pnr-kam``. Like
pundit_calc's ``make pnr`` it is not one of the per-landing checks.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - setting
     - value
   * - configuration
     - WORDS = 64 (``PKAM_WORDS``): the widest storage read mux and write fan-out
   * - clock
     - ``clk_i``, 2500 ps (400 MHz); setup at the slow corner WC, hold at the fast corner BC
   * - port delays
     - 500 ps (a fifth of the period) on every input but the clock, ``por_i``, ``rst_i``
       and ``pwr_fail_i`` included, and on every output; no timing exceptions
   * - synthesis
     - slang front end, ``-noabc``, the platform's adder map emptied, as for pundit_calc
   * - floorplan
     - standard cells only (the storage is 4,680 flops behind its wrapper); a square core
       at 40% utilisation of the synthesized area, placement density 0.6

The path that sets the clock is the one the chapter puts in one clock: a memory-window
address through the port select, the 65-entry read mux, the syndrome trees, the column
match and the verdict to the write enable of the entry written back.

One run, on the RTL as it stands, to the end. Figures from the flow's final reports, with
extracted parasitics:

============================== ==================================================
figure                         value
============================== ==================================================
worst setup slack, WC          +143 ps (minimum period 2357 ps, 424 MHz); TNS 0
worst hold slack, BC           +50 ps; TNS 0
setup and hold violations      0 and 0
router DRC violations          0 after the last iteration
antenna violations             0
nets routed                    26,046 of 26,046 (global and detailed route)
standard cells                 27,717 (4,978 flops), 4,129 um^2 at 41% of a
                               10,007 um^2 core
============================== ==================================================

The worst setup path starts at ``wb_adr_i`` and ends at a storage flop: the host read's
write-back path above. The worst register-to-register path, +286 ps, runs from the
controller state to a storage flop; the worst hold path is the power-fail synchronizer's
first flop to its second. Not yet run: a layout at WORDS = 8 or 32, and a gate-level
simulation of the netlist.
