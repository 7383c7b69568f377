pundit_kam: keep-alive constant memory
======================================

``pundit_kam`` is the constant (continuous) memory of a calculator: WORDS words of 64 bits
(sixteen BCD digits, or any bits) that stay while the calculator is switched off, on a
backup supply. It clears them when the backup supply first comes up, checks them when the
main supply returns, says so when the kept contents were lost, and protects every word with
a SEC-DED check byte (Hsiao (72,64)): single-bit errors are corrected, double-bit errors
detected. The check byte is stored masked with a fixed pattern and the entry's own index, so
a storage stuck at all zeros or all ones and a read of the wrong entry are detected too. A
background scrubber, error injection and a power-fail lock complete it. It is a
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

   Wishbone ─┬─► stb gate ─► pcom_wb_front ─reg_if─► pkam_regs ───────────────────────► irq_o
             │       ▲ hold                        ▲ │  ▲ scrub_if (interval, verdicts)  ▲ pf_if (grace, events)
             └─ strobe ────────────────────────────┘ │  └───────── pkam_scrub           └────── pkam_pfmon ◄─ pwr_fail_i
                                             host_if │                 ▲ scrub_if (grant, done) │ pcalc_sync2,
   por_i, rst_i ──────────────────────────► pkam_ctrl ◄────────────────┘                        │ grace timer
                                             clear, check, READY, LOCKED ◄───pf_if (lock_set)───┘
                                             port arbiter, read tag, write-data choice
                                   enc_if    │          store_if
              pkam_enc ◄─────────────────────┴──────────────► pkam_store ─store_if─► pkam_dec ─dec_if─► ctrl, regs, scrub
              64 → 72, XOR trees, check mask        (WORDS+1) x 72 flops,        syndrome with the
                                                    read register (72 flops)     check mask, correct, detect

The storage's read port is registered: an entry is fetched into the read register at one
edge and decoded in the clock after it. No path runs from a top-level input through both the
storage read mux and the decoder.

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
     - Wishbone responses: two wait states for a memory-window read, one for every other
       access (see `Host access`_)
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
     - top: parameter WORDS, flat ports, the range check, ``reset``, the strobe gate
       (``pcom_wb_front`` gets ``wb_stb_i & ~hold``), ``strobe = wb_cyc_i & wb_stb_i &
       ~wb_ack_o & ~wb_err_o`` for ``pkam_regs``, instances and interfaces
   * - pcom_wb_front
     - rtl/common/pcom_wb_front.sv
     - the family's Wishbone front end: the ``wb_*`` ports, ``pcom_reg_if.front``
   * - pkam_regs
     - rtl/kam/pkam_regs.sv
     - parameter WORDS; address decode, refusal rules, CSRs, the staged low half, the read
       capture, the answer flag of a memory-window read, the injection register, counters,
       causes, ``irq_o``; input ``strobe_i`` (the top's ``strobe``), output ``hold_o``
       (combinational: a memory-window read address with the answer flag low, the cycle
       model's ``hold``; with ``strobe_i``, the fetch clock of a memory-window read);
       ``pcom_reg_if.regs``, ``pkam_host_if.regs``, ``pkam_dec_if.user``,
       ``pkam_scrub_if.regs``, ``pkam_pf_if.regs``, ``irq_o``
   * - pkam_ctrl
     - rtl/kam/pkam_ctrl.sv
     - parameter WORDS, input ``por_i``; controller state, step counter, check verdict,
       CONTENTS, the storage port arbiter, the read tag (owner and entry of the read
       register), the scrub's completion and the write-data choice; ``pkam_host_if.ctrl``,
       ``pkam_store_if.ctrl``, ``pkam_enc_if.ctrl``, ``pkam_dec_if.user``,
       ``pkam_scrub_if.ctrl``, ``pkam_pf_if.ctrl``
   * - pkam_store
     - rtl/kam/pkam_store.sv
     - parameter WORDS; the storage wrapper: WORDS+1 entries of 72 bits in flops, not
       reset; one write port; one registered read port: the 72-bit read register, not
       reset, loaded at every edge with the entry ``rd_idx`` as it stands after that edge's
       write (write-first); ``pkam_store_if.store``
   * - pkam_enc
     - rtl/kam/pkam_enc.sv
     - combinational (no clock, no reset): the eight check-bit XOR trees and the entry's
       check mask; ``pkam_enc_if.enc``
   * - pkam_dec
     - rtl/kam/pkam_dec.sv
     - combinational, on the read register: syndrome trees with the check mask of the
       entry the register holds, column match, correction, verdict; ``pkam_store_if.dec``,
       ``pkam_dec_if.dec``
   * - pkam_scrub
     - rtl/kam/pkam_scrub.sv
     - parameter WORDS; interval counter, due flag, scrub pointer, scrub verdicts (the
       pointer and the due flag change when a scrub completes); ``pkam_scrub_if.scrub``,
       ``pkam_dec_if.user``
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
     - entry fetched into the read register at the edge that ends this clock
   * - rd_code
     - store
     - ``code_t``: the read register, the entry fetched at the previous edge as it stood
       after that edge (a write of the same entry at that edge is seen); 0 for an index
       above WORDS
   * - code_idx[6:0]
     - ctrl
     - the entry ``rd_code`` holds: the previous clock's ``rd_idx``, registered in the
       controller (the read tag); the decoder masks with its check mask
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
   * - idx[6:0]
     - ctrl
     - the entry the codeword is for: ``host_idx`` for a commit, the clear's entry
   * - code
     - enc
     - ``code_t``: the stored form, ``data`` with check bits ``ecc_check(data) ^
       check_mask(idx)``, combinational

.. list-table:: pkam_dec_if (modports dec, user, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - syndrome[7:0]
     - dec
     - stored check bits XOR the check bits recomputed from the stored data XOR
       ``check_mask(code_idx)``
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
     - ``code_t``: the stored codeword (stored form), with the bit in error flipped when
       ``single``; what a write-back writes to entry ``code_idx``

All five describe the read register, so they are valid in the clock after a fetch; what
acts on them is the owner of that fetch (the read tag), never the state alone.

.. list-table:: pkam_host_if (modports regs, ctrl, monitor)
   :header-rows: 1
   :widths: 20 12 68

   * - signal
     - driver
     - meaning
   * - host_sel
     - regs
     - ``strobe_i`` with an address in the memory window, any direction, refused or not
       (the fetch and answer clocks of a read, the request clock of a write): the scrubber
       may not fetch this clock
   * - host_fetch
     - regs
     - ``host_sel & hold_o``: the fetch clock of a memory-window read; in READY and LOCKED
       the port fetches entry ``host_idx`` at the edge that ends this clock
   * - host_dec
     - ctrl
     - the read register holds the host's fetch (read tag owner HOST): the previous clock
       was a fetch clock in READY or LOCKED
   * - host_idx[6:0]
     - regs
     - the addressed word k
   * - commit
     - regs
     - write the stored form of ``commit_data`` for entry ``host_idx``, XOR
       ``inject_mask``, into entry ``host_idx`` at the edge that ends this clock
   * - commit_data
     - regs
     - ``data_t``: {high half from ``wdata``, staged low half}
   * - inject_mask
     - regs
     - ``code_t``: codeword bits flipped by this commit; 0 unless INJECT.ARM
   * - writeback
     - regs
     - write the decoder's ``code`` into entry ``code_idx`` at the edge that ends this
       clock (the answer clock of a corrected host read, in READY)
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
     - the read register holds a check fetch (owner CHECK) in CHECK and it is corrected, or
       uncorrectable: count at the edge that ends this clock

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
     - ``run & due & ~host_sel & ~decode``: the port fetches entry ``idx`` for the scrubber
       at the edge that ends this clock
   * - decode
     - ctrl
     - the read register holds the scrubber's fetch (read tag owner SCRUB)
   * - done
     - ctrl
     - ``decode & run & ~commit``: the scrub completes at the edge that ends this clock
       (write-back, count, cause, pointer); ``decode & ~done`` drops it
   * - due
     - scrub
     - a scrub is due
   * - idx[6:0]
     - scrub
     - the entry scrubbed next, STATUS.SCRUB_PTR
   * - corr, uncorr
     - scrub
     - ``done`` and the verdict is single, or uncorrectable: count and cause at that edge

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
codeword bit 64+j is c\ :sub:`j`. Every entry is kept in the stored form of `Stored form:
pattern and index fold`_: entry k holds data d with check byte ``ecc_check(d) ^
check_mask(k)``.

The signature is SIGNATURE = ``0x4B41_4D5F_5349_4731`` ("KAM_SIG1" in ASCII), logical check
byte ``0x9F``, kept in entry WORDS in its stored form, check byte ``0x9F ^
check_mask(WORDS)`` (table below; ``signature_stored(WORDS)`` in the package). The clear
writes it last, after invalidating it first (entry WORDS gets the cleared word of entry
WORDS, data 0), so an interrupted clear never leaves a valid signature over partly cleared
data. The check accepts it when entry WORDS decodes clean or single (corrected) to exactly
SIGNATURE.

A lost backup rail leaves random contents; a storage stuck at all zeros or all ones, and a
read that returns another entry than the one addressed, decode uncorrectable in every entry
(see the stored form), so the check, the scrubber and a host read each catch them, the
signature included.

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

The syndrome is s = c (stored) XOR c (recomputed from the stored data) XOR the entry's check
mask (see `Stored form: pattern and index fold`_), bit j from equation j, so for a fetch of
the right entry s is the XOR of the columns of the flipped bits. The decoder's verdict:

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

Examples of the logical check byte ``ecc_check(data)``, to check an encoder against:

========================= ===========
data                      check byte
========================= ===========
``0000_0000_0000_0000``   ``00``
``0000_0000_0000_0001``   ``07``
``0123_4567_89AB_CDEF``   ``24``
``FFFF_FFFF_FFFF_FFFF``   ``00``
``4B41_4D5F_5349_4731``   ``9F``
========================= ===========

Stored form: pattern and index fold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The check byte above is the *logical* one, ``ecc_check(d)``. An entry keeps it masked:

   stored check byte of entry k = ``ecc_check(d) ^ check_mask(k)``,
   ``check_mask(k) = index_fold(k) ^ CHECK_PATTERN``, CHECK_PATTERN = ``0xAA``

``index_fold(k)`` XORs in one even-weight pair of check bits for every set bit of the 7-bit
entry index k (0 .. WORDS, so at most 64):

========== ================ =====
index bit  check bits       mask
========== ================ =====
k0         c0, c1           03
k1         c2, c3           0C
k2         c4, c5           30
k3         c6, c7           C0
k4         c1, c2           06
k5         c3, c4           18
k6         c5, c6           60
========== ================ =====

As equations: c0 ^= k0; c1 ^= k0 ^ k4; c2 ^= k1 ^ k4; c3 ^= k1 ^ k5; c4 ^= k2 ^ k5;
c5 ^= k2 ^ k6; c6 ^= k3 ^ k6; c7 ^= k3; and every c\ :sub:`j` ^= bit j of ``0xAA``.
``INDEX_FOLD``, ``CHECK_PATTERN``, ``index_fold``, ``check_mask``, ``ecc_check``,
``stored_code``, ``cleared_code`` and ``signature_stored`` are in the package.

Where it applies. Every write of a codeword uses the stored form of the entry it writes:
the encoder applies ``check_mask`` of its ``idx`` (a commit: the host's word; the clear:
each entry it writes). Every decode removes the mask of the entry the read register holds
(``code_idx``), so the syndrome is

   s = stored check byte ^ ``ecc_check(stored data)`` ^ ``check_mask(code_idx)``

for the check, the scrubber and host reads alike. A write-back writes the decoder's
``code``, which is still in stored form, to the same entry it was fetched from. Injection
flips bits of the stored form. The signature, the cleared words and every committed word
are in stored form; nothing in the storage is in the logical form.

Why it works. The mask cancels in a fetch of the right entry, so the code keeps its
single-error correction and double-error detection unchanged (the columns and the verdict
table above apply to s). ``index_fold`` is linear, each of its seven pairs has even weight,
and the seven are independent, so it maps the 128 indices one to one onto the 128
even-weight bytes. All columns of H have odd weight. Therefore:

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - entry k holds
     - syndrome of a fetch of entry k
     - verdict
   * - all 72 bits 0
     - ``check_mask(k)`` (since ``ecc_check(0) = 00``)
     - uncorr
   * - all 72 bits 1
     - ``~check_mask(k)`` (since ``ecc_check(FFFF_FFFF_FFFF_FFFF) = 00``: every row of H
       holds 26 data bits)
     - uncorr
   * - data all 0, check all 1; data all 1, check all 0
     - ``~check_mask(k)``; ``check_mask(k)``
     - uncorr
   * - entry j's stored word, j ≠ k (wrong entry read, or a write that landed in the
       wrong entry)
     - ``check_mask(j) ^ check_mask(k) = index_fold(j ^ k)``
     - uncorr
   * - entry j's stored word with one more bit flipped, j ≠ k
     - ``index_fold(j ^ k) ^`` a column: odd weight
     - never clean; may be taken for a single error, as a triple error may

Each of the four first rows has an even syndrome, the class of a double-bit error, so the
decoder's rule "non-zero and not a column" classes it uncorrectable. What is left to show
is that it is never zero:

* all zeros (and data 0 with check 0): ``check_mask(k) = 0`` needs ``index_fold(k) =
  AA``, whose only index is k = 90 (k1, k3, k4, k6: 0C ^ C0 ^ 06 ^ 60 = AA);
* all ones (and data 1 with check 1): ``~check_mask(k) = 0`` needs ``index_fold(k) =
  55``, whose only index is k = 85 (k0, k2, k4, k6: 03 ^ 30 ^ 06 ^ 60 = 55);
* two entries: ``index_fold(j ^ k) = 0`` needs j = k.

Both 85 and 90 lie above 64, so for every WORDS from 8 to 64 and every entry 0 .. WORDS all
of these are uncorrectable, the signature entry included. A computation over the H matrix of
this chapter confirmed it: for every WORDS 8 .. 64, all-zero, all-one and both half-stuck
entries at every index, and every ordered pair of distinct entries (4,160 at WORDS = 64)
decode uncorr; at every index 0 .. 64 the 72 single-bit errors decode single with their
column and all 2,556 double-bit errors uncorr.

``check_mask(k)`` and ``~check_mask(k)``, which are the syndromes of an all-zero and an
all-one entry k (hex, k = row + column); ``check_mask(k)`` is also the stored check byte of
the cleared word (data 0) of entry k:

===== ===== ===== ===== ===== ===== ===== ===== =====
k     +0    +1    +2    +3    +4    +5    +6    +7
===== ===== ===== ===== ===== ===== ===== ===== =====
0     AA/55 A9/56 A6/59 A5/5A 9A/65 99/66 96/69 95/6A
8     6A/95 69/96 66/99 65/9A 5A/A5 59/A6 56/A9 55/AA
16    AC/53 AF/50 A0/5F A3/5C 9C/63 9F/60 90/6F 93/6C
24    6C/93 6F/90 60/9F 63/9C 5C/A3 5F/A0 50/AF 53/AC
32    B2/4D B1/4E BE/41 BD/42 82/7D 81/7E 8E/71 8D/72
40    72/8D 71/8E 7E/81 7D/82 42/BD 41/BE 4E/B1 4D/B2
48    B4/4B B7/48 B8/47 BB/44 84/7B 87/78 88/77 8B/74
56    74/8B 77/88 78/87 7B/84 44/BB 47/B8 48/B7 4B/B4
64    CA/35
===== ===== ===== ===== ===== ===== ===== ===== =====

Stored check byte of the signature entry (entry WORDS), ``0x9F ^ check_mask(WORDS)``:

====== ===== ===== ===== ===== ===== ===== ===== =====
WORDS  +0    +1    +2    +3    +4    +5    +6    +7
====== ===== ===== ===== ===== ===== ===== ===== =====
8      F5    F6    F9    FA    C5    C6    C9    CA
16     33    30    3F    3C    03    00    0F    0C
24     F3    F0    FF    FC    C3    C0    CF    CC
32     2D    2E    21    22    1D    1E    11    12
40     ED    EE    E1    E2    DD    DE    D1    D2
48     2B    28    27    24    1B    18    17    14
56     EB    E8    E7    E4    DB    D8    D7    D4
64     55
====== ===== ===== ===== ===== ===== ===== ===== =====

Examples of the stored form, to check an encoder against:

========================= ===== ============== =================
data                      entry ``index_fold`` stored check byte
========================= ===== ============== =================
``0000_0000_0000_0000``   0     00             ``AA``
``0000_0000_0000_0000``   1     03             ``A9``
``0000_0000_0000_0000``   15    FF             ``55``
``0000_0000_0000_0000``   64    60             ``CA``
``0000_0000_0000_0001``   0     00             ``AD``
``0123_4567_89AB_CDEF``   5     33             ``BD``
``FFFF_FFFF_FFFF_FFFF``   0     00             ``AA``
``4B41_4D5F_5349_4731``   8     C0             ``F5``
``4B41_4D5F_5349_4731``   32    18             ``2D``
``4B41_4D5F_5349_4731``   64    60             ``55``
========================= ===== ============== =================

What it does not catch: a write meant for entry k that also lands in entry j leaves entry k
a valid, up-to-date word and entry j detected; a write that lands only in entry j leaves
entry k's old word, valid (stale data is not detectable by the code).

Encoder and decoder
~~~~~~~~~~~~~~~~~~~

The encoder and the decoder are XOR trees (reduction XOR over masked data), combinational;
the check mask adds at most two index bits and a constant to each tree. A commit's encoding
happens within the clock of the commit. A storage read takes two clocks: the *fetch clock*,
at whose end the read register loads the entry, and the *decode clock* after it, in which
the decoder works on the read register and whose ending edge takes the correction, the
counts, the causes, the write-back and the host's response. No path runs from a top-level
input through both the storage read mux and the decoder.

Controller
----------

::

            por_i                                   rst_i alone
              │                                          │
              ▼                                          ▼
         ┌─────────┐    check failed: MEMORY_LOST   ┌─────────┐
    ┌───►│  CLEAR  │◄───────────────────────────────│  CHECK  │
    │    │ WORDS+2 │                                │ WORDS+2 │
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
after the edge that entered the state, counting from 0. The clear only writes; the check
fetches entry s in step s and decodes it in step s + 1.

.. list-table:: clear: WORDS+2 clocks, one write per clock
   :header-rows: 1
   :widths: 20 30 50

   * - step s
     - entry written
     - codeword (stored form)
   * - 0
     - WORDS (signature)
     - ``cleared_code(WORDS)``: data 0, invalidates the signature first
   * - 1 .. WORDS
     - s - 1
     - ``cleared_code(s - 1)``: data 0, check byte ``check_mask(s - 1)``
   * - WORDS+1
     - WORDS
     - ``signature_stored(WORDS)``; READY from the edge that ends this clock

.. list-table:: check: WORDS+2 clocks, one fetch, one decode (and if need be one write) per clock
   :header-rows: 1
   :widths: 14 16 16 54

   * - step s
     - entry fetched
     - entry decoded
     - action at the edge that ends the clock
   * - 0
     - 0
     - \-
     - none (the read register holds no check fetch yet)
   * - 1 .. WORDS
     - s
     - s - 1
     - single: the corrected codeword is written back to entry s - 1, CHECK_CORR + 1;
       uncorr: UNCORR + 1, the check has failed
   * - WORDS+1
     - \-
     - WORDS (signature)
     - as above, and the check fails unless the verdict is clean or single with data
       SIGNATURE; then failed: CLEAR, MEMORY_LOST cause, CONTENTS = LOST; passed: READY,
       READY cause

A write-back to entry s - 1 and the fetch of entry s share a clock; they never touch the
same entry. The check always walks every entry, whatever it finds, so its length is fixed.
An uncorrectable word is left as it is; the clear that follows overwrites it.

With E the edge that starts a sequence (R for the reset sequences), READY from edge X: a
memory write accepted at X + 1 (its request clock is the first READY clock) is the first
served write; a memory read whose fetch clock is the first READY clock (fetched at X + 1,
accepted at X + 2, ACK in the clock after) is the first served read. A read fetched in the
last CLEAR or CHECK clock (fetch edge X) answers ERR at X + 1.

=================== ================ ===================== ==================== ===================
start               READY from edge  first served write    first served read    WORDS = 32: READY,
                    X                accepted at           accepted at          write, read
=================== ================ ===================== ==================== ===================
cold (``por_i``)    R + WORDS + 2    R + WORDS + 3         R + WORDS + 4        R + 34, 35, 36
warm, check passes  R + WORDS + 2    R + WORDS + 3         R + WORDS + 4        R + 34, 35, 36
warm, check fails   R + 2*WORDS + 4  R + 2*WORDS + 5       R + 2*WORDS + 6      R + 68, 69, 70
CLEAR accepted at E E + WORDS + 2    E + WORDS + 3         E + WORDS + 4        E + 34, 35, 36
=================== ================ ===================== ==================== ===================

At WORDS = 8 and 64: READY at R + 10 and R + 66 after a cold start or a passed check, R + 20
and R + 132 after a failed check. (Package: ``cold_ready_clocks``, ``warm_ready_clocks``,
``failed_ready_clocks``, ``check_read_clocks``.)

While the controller is in CLEAR or CHECK every memory-window access answers ERR and the
CSRs answer as always; STATUS.STATE shows CLEAR or CHECK, and a read of it accepted at
edge A shows the state of the clock before A. The READY cause marks the end of either
sequence.

A lock (``lock_set``) at edge L moves the controller to LOCKED from any state. The clock
before L is an ordinary clock of its state: its write lands at L and its counts count; only
the next state is LOCKED instead, and neither READY nor MEMORY_LOST sets at L. A check or
scrub fetch made at L is dropped in the first LOCKED clock: no write, no count, no cause; a
host read fetched at L is answered in LOCKED (see `Power fail`_). A clear cut short after
its first write and before its last leaves the signature invalid, so the next warm start
finds MEMORY_LOST. A warm reset (``rst_i``) at a clear's first edge, the edge after the one
that starts the clear, comes before that first write, as no storage write happens at a reset
edge: the check it starts finds the storage as the clear found it. After a host CLEAR that
is the old words, KEPT if they pass; after a failed check, the same words, which fail again.
A check cut short leaves the memory for the next warm start to check again.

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

Transfer timing. Memory-window writes and every CSR access follow the family's rule: the
strobe is accepted at the first edge at which ``wb_cyc_i & wb_stb_i`` is high with no
response on the bus, its effect happens there, and ACK or ERR is high in the clock after it
(one wait state). A memory-window read, any half, refused or not, k below WORDS or not, takes
one clock more, as the read port is registered:

* Its first clock, with ``wb_cyc_i & wb_stb_i`` high and no response on the bus, is the
  *fetch clock*: ``hold_o`` keeps the strobe from ``pcom_wb_front``, the port fetches
  entry k into the read register at the edge that ends it (the *fetch edge* F), and
  nothing else happens: no response, no effect.
* The next clock is the *answer clock*: the master still holds the request, the answer
  flag (set at F) lets the strobe through, ``pcom_wb_front`` sees ``req``, and the
  register unit answers from the decoder. Its ending edge A = F + 1 is the read's
  *accepting edge*: every effect of the read (capture, count, cause, write-back) and the
  response flop load there.
* ACK or ERR is high in the clock after A: two clocks after F, i.e. two wait states
  (strobe first high in clock n, response high in clock n+2). ``wb_dat_o`` loads at A.

Back-to-back reads run at one transfer per three clocks (fetch, answer, response); a write
or CSR access after a read has its request clock right after the read's response clock, as
after any transfer. A master that drops ``wb_cyc_i`` in the answer clock cancels the read: no
response, no effect, nothing but the read register changed (as pundit_calc's program-store
read). A reset at F or at A also cancels it; the held strobe is fetched again in the first
clock after the reset. The rules below name the accepting clock, which for a read is the
answer clock.

.. list-table:: a memory-window read of word k, ACK
   :header-rows: 1
   :widths: 30 14 14 14 14

   * - clock
     - n (fetch)
     - n+1 (answer)
     - n+2
     - n+3
   * - ``wb_cyc_i & wb_stb_i``
     - 1
     - 1
     - 1 (next transfer) or 0
     - \-
   * - ``hold_o``, answer flag
     - 1, 0
     - 0, 1
     - \-, 0
     - \-
   * - ``req`` (``pcom_reg_if``)
     - 0
     - 1
     - 0
     - next transfer
   * - read register
     - \-
     - entry k
     - \-
     - \-
   * - ``wb_ack_o``, ``wb_dat_o``
     - 0
     - 0
     - 1, the half
     - 0
   * - capture, counts, causes, write-back
     - \-
     - land at the edge ending n+1
     - \-
     - \-

Writes: a 64-bit word is written as two transfers, low half first.

* A low-half write of word k stages it: STAGED = 1, STAGED_WORD = k, the low half kept. The
  storage does not change. A later low-half write, to any word, replaces the staged half.
* A high-half write of word k with a half staged for k commits: entry k gets the stored
  form ``stored_code({high half, staged low half}, k)``, XOR the injection mask, all 72
  bits at the accepting edge, in one write. STAGED clears at that edge.
* A high-half write with nothing staged, or with the half staged for another word, answers
  ERR and changes nothing (the staged half stays).
* The staged half is discarded by a commit, by a reset and by an accepted CLEAR, and by
  nothing else; reads, CSR accesses and refused transfers leave it.

A commit is one write at one edge, so no commit tears: a reset or the lock between the two
halves leaves the old word (the reset discards the staged half; after the lock the high
half is refused), and a commit accepted at the lock edge L itself lands whole at L.

Reads: the host reads the low half first.

* A low-half read of word k decodes entry k as fetched at F (masked with entry k's check
  mask). Clean or single: ACK with bits 31..0 of the corrected data, and the capture loads
  word k's whole corrected data (the capture now holds word k). Single also counts
  READ_CORR + 1, sets CORRECTED and, if the answer clock is in READY, writes the corrected
  codeword back to entry k at the accepting edge A (not in LOCKED).
* A high-half read of word k with the capture holding word k answers bits 63..32 of the
  capture, ACK, whatever the storage holds now; the fetch still happens (the port is the
  host's), but its verdict is not used.
* A high-half read of word k with the capture empty or holding another word reads entry k
  as a low-half read does (correction, count, cause, write-back) and answers bits 63..32,
  but leaves the capture as it is.
* An uncorrectable entry answers ERR, sets UNCORRECTABLE and counts UNCORR + 1 at A; the
  capture and the storage are unchanged. This is the block's one exception to the family's
  rule that ERR has no side effect (see `Refused accesses`_), and it applies only when no
  other refusal applies.
* The host's write-back of a corrected word never meets another write: a commit needs the
  bus, which the read holds, and the scrubber can neither fetch in the read's two clocks
  (``host_sel``) nor be decoding in its answer clock (it would have fetched in the fetch
  clock). A scrub write-back at F to the entry the host fetches at F is seen by the fetch
  (the read register is write-first), so the host reads the corrected word and counts no
  second correction.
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
ends clock n+2, in one write. Writes keep one wait state: a commit encodes ``wb_dat_i``
with the staged half and writes in its request clock, with no storage read.

Storage port
------------

One write port and one registered read port. At every edge the read register loads the
entry ``rd_idx`` as it stands after that edge (a write of the same entry at the same edge
is seen: write-first), and the controller's read tag records who fetched it and which
entry (``code_idx``). In the next clock the decoder works on the register, and only the
owner in the tag acts on its verdict:

============================ =============================== ================================
clock's state                fetch (owner, entry)            decode clock acts when
============================ =============================== ================================
CLEAR                        none                            \-
CHECK, step 0 .. WORDS       (CHECK, step)                   the state is still CHECK
CHECK, step WORDS+1          none                            \-
READY, LOCKED, host_fetch    (HOST, k)                       the read is answered (``req``)
READY, ``grant``             (SCRUB, pointer)                ``done``: READY and no commit
otherwise                    none                            \-
============================ =============================== ================================

The read tag resets to owner NONE; the read register itself is not reset, and a decode with
owner NONE has no effect. A host fetch never happens in CLEAR or CHECK, so a read whose
fetch clock is in CLEAR or CHECK has an owner other than HOST in its answer clock (CHECK
while the check still fetches, NONE otherwise) and answers ERR (the rule "memory-window
access while the controller is in CLEAR or CHECK" for reads).

Who has the ports. In CLEAR and CHECK the controller has both. In READY and LOCKED the host
has the read port in the fetch clock of every memory-window read (``host_fetch``); the
scrubber may fetch only in a clock with no memory-window strobe at all (``host_sel`` low:
not the fetch or answer clock of a read, nor the request clock of a write) and only when no
scrub of its own is in its decode clock. The host never waits for the scrubber; the scrubber waits.

Writes, at most one per edge:

=================== ======================================= =====================================
writer              clock                                   entry, codeword
=================== ======================================= =====================================
clear               every CLEAR clock                       the clear table's
check write-back    CHECK decode clock, single              ``code_idx``, decoder's ``code``
commit              request clock of an accepted high-half  k, ``stored_code(data, k)`` ^ mask
                    write, READY
host write-back     answer clock of a corrected read, READY ``code_idx`` (= k), decoder's ``code``
scrub write-back    scrub decode clock with ``done``,       ``code_idx`` (= pointer), decoder's
                    single                                  ``code``
=================== ======================================= =====================================

They never meet: the controller's sequences own CLEAR and CHECK; in READY the bus carries
one transfer at a time, so a commit and a host write-back never share a clock, and a scrub
decode clock never is a host answer clock. The one place two could meet, a commit accepted
in a scrub's decode clock, is resolved for the host: the scrub is dropped (no write, no
count, no cause, pointer and due flag unchanged) and is fetched again at the next chance,
which also keeps a scrub from writing back a word older than the commit. No write lands at
an edge with a reset high, and none in a LOCKED clock.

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
* A scrub takes two clocks. Its fetch clock is one in which a scrub is due, the host has
  no memory-window strobe, and no scrub is in its decode clock (``grant``): the port
  fetches the pointer's entry. In the decode clock after it the scrub completes
  (``done``) unless the controller has left READY or a host commit is accepted in that
  clock; completing: single: the corrected codeword is written back to the pointer's entry
  at the edge that ends the decode clock, SCRUB_CORR + 1, SCRUB_CORRECTED; uncorr: no
  write, UNCORR + 1, SCRUB_UNCORRECTABLE; clean: nothing. The pointer advances and the due
  flag clears at that edge (unless a new wrap sets it at the same edge).
* A scrub that does not complete is dropped: nothing is written or counted, the pointer
  stays, and in READY the due flag stays, so the same entry is fetched again at the next
  ``grant``.
* A wrap that finds a scrub still due merges with it. A SCRUB write in a scrub's decode
  clock clears the due flag and the counter, and the scrub in flight completes.

Entering READY, or writing SCRUB, at edge X with I > 0 and no host traffic: for I >= 2 the
n-th scrub fetches at edge X + n*I + 1 and completes at X + n*I + 2 (n = 1, 2, ..); for
I = 1, one scrub every two clocks, completing at X + 2n + 1. A host strobe in the clock a
scrub would fetch moves the fetch one clock later per such clock; a commit in its decode
clock drops it, and the fetch in the commit's response clock completes one clock later (two
clocks late in all); the wraps stay on their grid.

Error injection
---------------

INJECT arms a one-shot fault for field tests. BIT0 and BIT1 are codeword bit positions,
0 .. 71 (0 .. 63 data, 64 + j check bit c\ :sub:`j`); DOUBLE = 0 flips BIT0 only, 1 flips
BIT0 and BIT1 (which must differ). With ARM = 1 the next commit stores its codeword (the
stored form) with those bits inverted, and ARM clears at that commit's edge. Only host commits take the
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
* A read fetched at L (fetch clock in READY, answer clock in LOCKED) is answered as a
  LOCKED read: data, counts and causes, no write-back. A read whose answer edge is L is a
  READY read: its write-back lands at L. A scrub fetched at L and a check fetch made at L
  are dropped in the first LOCKED clock (no write, count or cause).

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

The family's rule is that ERR has no side effect at all. This block keeps it with one stated
exception: a memory-window read refused only because its entry is uncorrectable answers ERR
and also sets the UNCORRECTABLE cause and counts UNCORR + 1 at its accepting edge, so that
the host and the interrupt learn of the loss (nothing else changes: no capture, no
write-back, storage, staging and every other register as they were). Every other ERR below
has no side effect.

ERR answers:

* any address not in the map: 0x200 .. 0x7FC, 0x820 .. 0xFFC, and words k >= WORDS of the
  memory window;
* a memory-window read or write whose ``wb_sel_i`` is not 1111;
* any memory-window access while the controller is in CLEAR or CHECK; for a read, in its
  fetch clock or its answer clock (a fetch clock in CLEAR or CHECK gives the read tag no
  HOST owner);
* a memory-window write in LOCKED;
* a high-half write with no low half staged for the same word;
* a memory read whose entry is uncorrectable, no other rule applying: the one exception
  above (sets UNCORRECTABLE, UNCORR + 1);
* a CSR write whose ``wb_sel_i`` is not 1111 (CSR reads ignore ``wb_sel_i``);
* a write to STATUS or COUNTS (read-only);
* a COMMAND write with CLEAR = 1 unless the controller is READY and ``lock_set`` is low,
  both in the accepting clock (the whole write is refused, COUNT_CLEAR too);
* an INJECT write with BIT0 > 71, or with DOUBLE = 1 and BIT1 > 71 or BIT1 = BIT0.

Conditions are those of the accepting clock (for a memory-window read, the answer clock; the
master holds the request unchanged from the fetch clock). Everything else answers ACK; an
ERR or a write loads ``wb_dat_o`` with 0. A memory-window read answers ERR, like ACK, two
wait states after its first clock; every other ERR comes after one. A transfer whose
accepting edge has ``por_i`` or ``rst_i`` high has no effect and no response, nor has a
read whose fetch edge has; the master's held strobe is taken again from the first clock
after the reset (a read: fetch at the first edge after the reset, answer at the second, ERR
since the controller is then in CLEAR or CHECK).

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
   * - read port
     - read tag owner NONE, ``code_idx`` 0; the answer flag 0; the read register is not
       reset (its contents act on nothing while the tag is NONE)
   * - power-fail monitor
     - synchronizer flops 0, previous sample 0, WATCH, grace counter 0

Cycle model
-----------

The reference model can follow these rules clock by clock. Values on the right are those
of the clock before the edge; everything updates at the edge together. ``reset`` is
``por_i | rst_i``; at an edge with ``reset`` high only the reset state above applies.

::

   bus (every clock; wb_* are the inputs, ack and err the output flops):
     strobe     = wb_cyc_i & wb_stb_i & !ack & !err
     window     = address bits 11:9 == 0;   k = bits 8:3;   h = bit 2
     hold       = window & !wb_we_i & !answer
     host_sel   = strobe & window
     host_fetch = host_sel & hold                       fetch clock of a memory read
     req        = strobe & !hold                         pcom_wb_front takes the request
     answer    <= host_fetch
     at an edge with req: ack <= !refuse; err <= refuse; dat <= read & !refuse ? rdata : 0
     at every other edge: ack <= 0; err <= 0; dat held

   read port:
     fetch (owner, entry) = CLEAR:                none
                            CHECK, step <= WORDS: (CHECK, step)
                            CHECK, step == WORDS+1: none
                            READY or LOCKED:      host_fetch: (HOST, k)
                                                  grant:      (SCRUB, ptr)
                                                  otherwise:  none
     rr  <= entry fetched, as it stands after this edge's write   (write-first)
     tag <= (owner, entry)
     v, dd, dc = verdict (clean, single, uncorr), corrected data, corrected stored
                 codeword of rr, decoded with check_mask(tag.entry)
     stored(x, e) = stored_code(x, e) = {x, ecc_check(x) ^ check_mask(e)}

   controller:
     CLEAR:  write e(step) with c(step)              e, c from the clear table
             if step == WORDS+1: next READY, READY cause   else step <= step + 1
     CHECK:  if tag.owner == CHECK:
               if v == single: write dc to entry tag.entry; CHECK_CORR += 1
               if v == uncorr: UNCORR += 1; failed <= 1
             if step < WORDS+1: step <= step + 1
             else: bad = failed | v == uncorr | dd != SIGNATURE; step <= 0; failed <= 0
                   bad: next CLEAR, MEMORY_LOST cause, CONTENTS <= LOST
                   else: next READY, READY cause
     READY:  CLEAR accepted: next CLEAR, step <= 0, CONTENTS <= CLEARED,
                             STAGED <= 0, capture emptied
     LOCKED: nothing
     lock_set: next LOCKED instead (writes and counts above stand; no READY or
               MEMORY_LOST cause, CONTENTS unchanged)

   host transfer with req, not refused (k word, h half):
     low write:   STAGED <= 1; STAGED_WORD <= k; low <= wdata
     high write:  write entry k with stored({wdata, low}, k) ^ mask; STAGED <= 0; ARM <= 0
                  mask = ARM ? bit BIT0 | (DOUBLE ? bit BIT1 : 0) : 0
     low read:    rdata = dd[31:0]; capture <= (word k, dd)
     high read:   capture holds k: rdata = capture[63:32]
                  else: rdata = dd[63:32]
     either read from the storage with v == single:
                  CORRECTED cause; READ_CORR += 1; in READY write dc to entry tag.entry
   a memory read with req is refused, besides the address, select and state rules, when
     tag.owner != HOST (its fetch clock was in CLEAR or CHECK), and when it reads the
     storage (low half, or high half without a capture of k) and v == uncorr
   host memory read refused only because v == uncorr:
                  UNCORRECTABLE cause; UNCORR += 1
   a host-owned tag in a clock without req (the master dropped CYC): nothing

   scrubber (run = READY, I = SCRUB.INTERVAL, commit = an accepted high-half write):
     decode = tag.owner == SCRUB
     grant  = run & due & !host_sel & !decode
     done   = decode & run & !commit
     if !run | I == 0 | SCRUB write accepted: count <= 0; due <= 0
     else: wrap = count == I-1; count <= wrap ? 0 : count + 1; due <= wrap | due & !done
     if done: ptr <= ptr == WORDS ? 0 : ptr + 1
              v == single: write dc to entry tag.entry; SCRUB_CORR += 1;
                           SCRUB_CORRECTED cause
              v == uncorr: UNCORR += 1; SCRUB_UNCORRECTABLE cause
     decode & !done: nothing (dropped)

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
edge, as ``we`` high in that clock. "As it stands after this edge's write" is the only
place where a value after the edge is used: a fetch and a write of the same entry at one
edge give the read register the written codeword.

Verification plan
-----------------

A C++ Verilator harness at the ``pundit_kam`` top with a Wishbone bus-functional model
like pundit_calc's, drivers for ``por_i``, ``rst_i`` and ``pwr_fail_i`` (changed between
edges), backdoor access to the storage entries (to plant errors and stuck or swapped
entries, and to read codewords), and a reference model written from this chapter with its
own encoder, stored form and decoder typed in from the tables above (the H matrix from its
construction rule, the fold from the index-bit table, the pattern 0xAA); named seeds;
random initial state; assertions on; WORDS = 8, 32 and 64. The tests must check:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - group
     - checks
   * - code
     - logical encoder against the example table and the model for random data; stored
       form against its example table, the ``check_mask`` table and the signature table at
       every WORDS 8 .. 64 (the model's own tables, against the chapter's); every one of
       the 72 single-bit errors corrected (data and codeword) with its syndrome, at entries
       0, 1, WORDS - 1 and WORDS; all 2,556 double-bit errors of random words
       uncorrectable; all-zero, all-one and half-stuck entries uncorrectable at every
       index 0 .. WORDS; entry j's word read at entry k uncorrectable for every j ≠ k
   * - cold start
     - from random storage contents: every entry ``cleared_code(k)`` and the signature
       entry ``signature_stored(WORDS)`` afterwards; READY exactly at R + WORDS + 2; memory
       writes ERR up to R + WORDS + 2 and served from R + WORDS + 3; reads fetched up to
       R + WORDS + 2 ERR, the first served read accepted at R + WORDS + 4; STATUS during
       and after; ``por_i`` with ``rst_i``; ``por_i`` held several clocks
   * - warm start
     - clean memory kept (CONTENTS KEPT, READY at R + WORDS + 2); single-bit errors
       planted in words and in the signature corrected in place and counted; an
       uncorrectable word, a wrong signature, an uncorrectable signature, an all-zero, an
       all-one and a swapped pair of entries (words, and a word with the signature):
       MEMORY_LOST, CONTENTS LOST, memory cleared, READY at R + 2*WORDS + 4; UNCORR
       counting every uncorrectable entry of the failed check
   * - host CLEAR
     - from READY: the clear, its length, CONTENTS CLEARED, staged half and capture
       discarded; refused in CLEAR, CHECK, LOCKED and at the lock edge; a scrub fetched
       in the CLEAR's request clock dropped
   * - 64-bit writes
     - low then high commits both halves in stored form with correct check bits in one
       edge, one wait state; high without a staged low, or staged for another word: ERR,
       staged half kept; low overwrite; STAGED, STAGED_WORD; partial selects ERR; reset
       between the halves leaves the old word
   * - 64-bit reads
     - two wait states for every memory-window read, ACK and ERR alike (response in the
       clock after the answer edge); back-to-back reads at one per three clocks; low then
       high consistent when the word is committed between them; high without a capture
       reads the storage; capture kept by a commit, emptied by CLEAR and reset; single-bit
       error corrected, counted, written back at the answer edge (READY) or not (LOCKED,
       and a read fetched at the lock edge); uncorrectable: ERR, UNCORRECTABLE, UNCORR,
       nothing else changed; a read fetched in the last CHECK or CLEAR clock ERR; CYC
       dropped in the answer clock: no response, no effect; reset at the fetch edge and at
       the answer edge
   * - scrubber
     - off at 0; completion edges X + n*I + 2 for I = 2 and random values, X + 2n + 1 for
       I = 1; pointer wraps after WORDS; corrections and uncorrectable entries counted
       with their causes; host strobes delaying a fetch clock by clock; a commit in a
       scrub's decode clock dropping it (no write, no count, same entry again, two clocks
       late); a scrub write-back at the edge a host read fetches the same entry (the host
       reads the corrected word, READ_CORR unchanged); a SCRUB write restarting the
       interval; stopped outside READY, a scrub fetched at the lock edge dropped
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
     - one ACK or ERR per transfer; one wait state for writes and CSRs, two for
       memory-window reads; back-to-back block cycles; no response without CYC and STB;
       the cycle-abort rule; a transfer at a reset edge
   * - interrupts
     - every cause with its enable, write-one-to-clear, set winning over a same-edge
       clear, ``irq_o`` one clock after cause or enable
   * - reset in operation
     - ``rst_i`` and ``por_i`` at random clocks in every controller state, during the
       grace time, between write halves and between a read's fetch and answer: reset
       state, then the right sequence

Planted entries. Every stuck, swapped or erroneous entry is planted through the bench's
storage access (``u_store.entries``) between edges, never through the product's ports, and
the model gets the same plant. A swapped pair exchanges the 72-bit stored words of two
entries, each valid for its own index.

Random streams. Each stream is 4,000 operations on a named seed, checked against the model
at every clock, and mostly in READY over the whole memory. The bench counts the mix and
fails the stream outside these bounds (it prints them with its PASS line):

============================================================== ===========
share of the stream's Wishbone transfers                       bound
============================================================== ===========
memory-window reads answered ACK plus commits answered ACK     at least 60%
reads among those accepted reads and commits                   30% .. 70%
transfers answered ERR (every refusal, uncorrectable included) at most 15%
CSR accesses                                                   at most 25%
words k < WORDS both committed and read at least once          every one
resets plus power-fail warnings                                at most 1 per 200 operations
planted single-bit errors; stuck, swapped or double plants     at least 20; at least 3
============================================================== ===========

Cover points. Each is counted by the bench (or a bound covergroup) under its label and must
be hit at each of WORDS 8, 32 and 64; a miss fails ``make test-kam``. The last column is
what the tests check at the point, against the model.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - label
     - event
     - expected
   * - ``cp_state_<S>_<reset>``, S in clear, check, ready, locked; reset in por, rst,
       both (12)
     - that reset taken in a clock of state S
     - reset state; CLEAR after por and both, CHECK after rst alone
   * - ``cp_pf_rise_<S>`` (4)
     - the synchronized warning rises (T) in state S
     - POWER_FAIL at T; the lock at T + G
   * - ``cp_lock_in_<S>``, S in clear, check, ready (3)
     - the lock edge L in state S
     - LOCKED from L; no READY or MEMORY_LOST at L
   * - ``cp_corr_check``
     - a single-bit error corrected by the warm-start check
     - write-back, CHECK_CORR + 1, no cause but READY
   * - ``cp_corr_scrub``
     - a single-bit error corrected by a completed scrub
     - write-back, SCRUB_CORR + 1, SCRUB_CORRECTED
   * - ``cp_corr_read_low``, ``cp_corr_read_high``, ``cp_corr_read_locked``
     - a single-bit error corrected by a host low read, a high read without capture, a
       read in LOCKED
     - READ_CORR + 1, CORRECTED; write-back in READY only
   * - ``cp_inject_single_data``, ``cp_inject_single_check``, ``cp_inject_double_dd``,
       ``cp_inject_double_dc``, ``cp_inject_double_cc``
     - a commit with one bit injected (data, check) or two (data-data, data-check,
       check-check), then read
     - single: corrected as above; double: uncorr
   * - ``cp_zero_check``, ``cp_one_check``, ``cp_swap_check``
     - an all-zero entry, an all-one entry, a swapped pair at the warm-start check
     - UNCORR + 1 per such entry, MEMORY_LOST, CONTENTS LOST, cleared, READY at
       R + 2*WORDS + 4
   * - ``cp_zero_scrub``, ``cp_one_scrub``, ``cp_swap_scrub``
     - the same entries reached by a completed scrub
     - UNCORR + 1, SCRUB_UNCORRECTABLE, entry unchanged
   * - ``cp_zero_read``, ``cp_one_read``, ``cp_swap_read``
     - the same entries read by the host (each entry of the pair)
     - ERR, UNCORR + 1, UNCORRECTABLE, capture unchanged
   * - ``cp_zero_sig``, ``cp_one_sig``
     - an all-zero and an all-one signature entry at the check
     - UNCORR + 1, MEMORY_LOST
   * - ``cp_scrub_drop_commit``
     - a commit accepted in a scrub's decode clock
     - scrub dropped, same entry fetched again
   * - ``cp_scrub_forward``
     - a scrub write-back at the edge a host read fetches the same entry
     - host reads the corrected word, READ_CORR unchanged
   * - ``cp_read_fetch_at_lock``, ``cp_read_fetch_in_seq``, ``cp_read_cancel``,
       ``cp_read_reset_fetch``, ``cp_read_reset_answer``
     - a read fetched at L; fetched in the last CHECK or CLEAR clock; CYC dropped in the
       answer clock; a reset at the fetch edge; at the answer edge
     - answered in LOCKED without write-back; ERR; no response; no response, fetched again
   * - ``cp_count_saturate``, ``cp_count_clear_event``
     - a counter at 255 with an event; COUNT_CLEAR at an event's edge
     - stays 255; 1

Formal properties. Each is an assertion of one expression for SymbiYosys on the top, with
the Wishbone inputs, ``por_i``, ``rst_i`` and ``pwr_fail_i`` free under the family's
classic-master rule (a request held unchanged from its strobe to its response; CYC may drop
at any clock), checked outside reset unless the property is about a reset edge, and the
same property as concurrent SVA in a bound checker, run in every Verilator test (see
`Formal proofs`_):

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - label
     - property
   * - ``p_no_write_locked_reset``
     - ``store.we`` never with ``por_i`` or ``rst_i`` high, and never in a clock whose
       state is LOCKED
   * - ``p_commit_whole``
     - a commit writes, in its clock, entry ``host_idx`` with all 72 bits
       ``stored_code(commit_data, host_idx) ^ inject_mask``; ``store.we`` is high and no
       other entry changes at that edge
   * - ``p_clear_order``
     - in CLEAR, step 0 writes entry WORDS with ``cleared_code(WORDS)``, step WORDS + 1
       writes entry WORDS with ``signature_stored(WORDS)``, and no step between writes
       entry WORDS
   * - ``p_scrub_yields``
     - ``grant`` never with ``host_sel``; in READY and LOCKED ``host_fetch`` always
       fetches ``host_idx``
   * - ``p_ready_clean_check``
     - READY is never entered from CHECK at an edge when the check has counted an
       uncorrectable entry since its start (a checker flop) or the signature decode is
       uncorr or not SIGNATURE
   * - ``p_one_writer``
     - at most one of clear write, check write-back, commit, host write-back and scrub
       write-back per clock
   * - ``p_locked_sticky``
     - the state leaves LOCKED only at a reset edge
   * - ``p_verdict``
     - ``single`` and ``uncorr`` never together; ``single`` only for a column syndrome
   * - ``p_tag_owner``
     - check counts and write-backs only with owner CHECK, host read answers from the
       storage only with owner HOST, scrub completions only with owner SCRUB
   * - ``p_read_wait``
     - a memory-window read is answered exactly two clocks after its fetch edge unless CYC
       drops or a reset comes; every other transfer one clock after its accepting edge (the
       master holding its request until the response)

Bound checkers assert at every clock, besides the properties above: at most one response
per accepted request; the host never has the port in CLEAR or CHECK; the controller's step
below WORDS + 2; every written word a codeword in stored form for the entry written (after
the injection mask); the master holding its request from the fetch clock to the response.

Verification
------------

``make test-kam`` builds one Verilator binary per WORDS = 8, 32 and 64 in
``$(BUILD)/kam/`` with every bound checker, the formal twins, the cover points and the
storage's test access, and runs every test from random initial state (``--x-initial
unique``, ``+verilator+rand+reset+2``, a named seed per test) with assertions on. Each test
prints ``PASS kam.NAME WORDS=N`` or ``FAIL ...`` with its measured figures; after the last
test at a WORDS, ``kam.cover_points`` prints how many of the 49 cover points of the plan
were hit at that WORDS and fails if one was missed. The run exits non-zero on any failure.

The bench drives the bus with its own checking Wishbone master (``tests/kam/kam_wb_bfm.*``),
the family's classic master of ``tests/common`` with a wait-state count per request: the
shared bus model expects every response after one wait state, and a memory-window read
here takes two. The master samples each response exactly at the request's wait states
(two for a memory-window read, one for every other transfer) and fails a response that
comes early, late, twice, without a strobe or after CYC dropped, ACK with ERR, or ERR with
data other than 0; idle clocks drive CYC or STB alone.

::

   named seed ─► Harness ──ports──► pundit_kam (+ bound checkers)
                   │  master, por_i / rst_i / pwr_fail_i drivers   │ u_store.entries
                   │                                               ▼
                   └──same inputs──► KamModel ──► compare every clock: wb_ack_o,
                                     (cycle model)   wb_err_o, wb_dat_o, irq_o and
                                                     every storage entry

The reference model (``tests/kam/kam_model.cpp``) follows the cycle model of this chapter
edge by edge, the read register and its read tag included; its Hsiao code and stored form
(``kam_code.cpp``) are built from the construction rule of the H matrix, the index-bit table
and the pattern 0xAA, not from the package. The bench copies the block's random initial
storage into the model before the first edge, so a cold or warm start from random contents
is predicted exactly.

.. list-table:: tests, by source file (each runs at WORDS = 8, 32 and 64)
   :header-rows: 1
   :widths: 26 74

   * - file: tests
     - checks
   * - test_code: code_model, code_block
     - the model's code against the check-bit equations (data-bit lists and masks), the
       column syndromes, the examples, the index-fold table, the ``check_mask`` and
       signature tables and the stored-form examples typed in from this chapter; 2,000
       random words; all 72 single errors corrected with their syndromes and all 2,556
       double errors uncorrectable, logical and at entries 0, 1, WORDS - 1 and WORDS;
       all-zero, all-one and half-stuck entries at every index and every entry's stored
       word read at every other index uncorrectable (72, 1,056 and 4,160 such pairs at
       WORDS 8, 32 and 64). On the block: committed check bytes read through the storage
       access against the typed equations and masks; every single-bit error of a stored
       word corrected on a host read (low half, or high half without a capture) and written
       back; every double-bit error answered ERR
   * - test_start: cold_start, warm_keep, warm_single_errors, warm_lost
     - from random storage: STATUS during the clear, READY at R + WORDS + 2 (from
       ``irq_o``), every entry ``cleared_code(k)`` and the signature entry
       ``signature_stored(WORDS)``; a memory write accepted at R + WORDS + 2 ERR and at
       R + WORDS + 3 served, a read fetched at R + WORDS + 2 ERR and one accepted at
       R + WORDS + 4 served, after ``por_i`` and after ``rst_i``; ``por_i`` with ``rst_i``
       and held 7 clocks. A clean check keeps the data (CONTENTS KEPT, READY at
       R + WORDS + 2, COUNTS 0); single errors in five words and the signature corrected in
       place and counted; a double error, a wrong, an uncorrectable, an all-one and an
       all-zero signature, random storage: MEMORY_LOST, CONTENTS LOST, memory cleared,
       READY at R + 2*WORDS + 4, CHECK_CORR and UNCORR
   * - test_host: host_writes, host_reads, injection, refused_accesses
     - staging and the commit in one write, STAGED and STAGED_WORD, refused high halves
       with the staged half kept, low overwrite; the capture against a commit between the
       halves, a high half without a capture read from the storage, single errors
       corrected, counted and written back, double errors ERR with UNCORRECTABLE and UNCORR
       only; injection of one and two bits at data, check and bit 71, ARM clearing at the
       commit, refused settings, no injection on clear, check or scrub; partial selects,
       unmapped addresses, words beyond WORDS, read-only registers, memory access in the
       clear and the check: ERR, every CSR, the staged half, the capture and every entry
       unchanged
   * - test_planted: planted_check, planted_scrub, planted_read, stored_form
     - an all-zero entry, an all-one entry and swapped pairs (two words; a word and the
       signature), planted through the storage access: at the warm-start check UNCORR + 1
       per entry, MEMORY_LOST, CONTENTS LOST, memory cleared, READY at R + 2*WORDS + 4
       (all-zero and all-one signatures too); reached by a scrub UNCORR + 1,
       SCRUB_UNCORRECTABLE, entry unchanged; read by the host ERR, UNCORR + 1,
       UNCORRECTABLE, capture kept; every committed word's stored check byte
       ``ecc_check(d) ^ index_fold(k) ^ 0xAA``, the signature's ``0x9F ^ check_mask(WORDS)``
   * - test_scrub: scrub_timing, scrub_rules
     - off at 0; completion edges X + n*I + 2 for I = 2 and a random interval and
       X + 2n + 1 for I = 1, the pointer walking WORDS + 1 entries and wrapping, SCRUB_CORR
       and SCRUB_CORRECTED; a host read's two strobe clocks delaying a fetch by two; a
       commit in a scrub's decode clock dropping it (same entry again, two clocks late,
       never written back over the commit); a write-back at the edge a host read fetches
       the same entry (the host reads the corrected word, READ_CORR unchanged); a SCRUB
       write restarting the interval; uncorrectable entries counted with their cause and
       left; a scrub fetched in a CLEAR's request clock and at the lock edge dropped, none
       in LOCKED
   * - test_power: power_fail_grace, power_fail_rules, power_fail_in_sequences
     - POWER_FAIL at E0 + 2 and ``irq_o`` one clock later; the lock at T + G for G = 0, 1,
       2, a random value and the reset value 4,000, a commit accepted at L served and one at
       L + 1 refused; in LOCKED reads served, writes and CLEAR refused; a warning that falls
       before L still locks; GRACE written after T ignored; a reset in the grace time ends
       the warning; a lock in a check (next warm start keeps the data) and in a clear (next
       warm start MEMORY_LOST)
   * - test_states: reset_in_states, power_fail_in_states, read_timing, read_cut,
       read_at_lock, clear_command
     - ``por_i``, ``rst_i`` and both in each of CLEAR, CHECK, READY and LOCKED: CLEAR after
       ``por_i``, CHECK after ``rst_i`` alone, no causes; the warning rising in CLEAR,
       CHECK and READY (lock at T + 3, POWER_FAIL and LOCKED, CONTENTS unchanged) and again
       in LOCKED; a lock at the last edge of a passing and of a failing check (no READY, no
       MEMORY_LOST, CONTENTS KEPT); back-to-back memory-window reads one per three clocks, a
       read then a write then a CSR read; CYC dropped in a read's answer clock (no
       response, no count, no write-back, capture kept); a reset at the fetch edge and at
       the answer edge (no response, the held strobe taken again at R + 1); a read fetched
       at L answered in LOCKED without write-back, one answered at L written back; the CLEAR
       command: READY at E + WORDS + 2, CONTENTS CLEARED, staged half and capture
       discarded, first served write at E + WORDS + 3 and read at E + WORDS + 4, refused
       in CLEAR, CHECK, LOCKED and at the lock edge
   * - test_regs: registers, interrupts, bus
     - every reset word after ``por_i`` and after ``rst_i``, write and read back, unlisted
       bits 0, READ_CORR saturating at 255, COUNT_CLEAR against a same-edge scrub
       correction; every cause with its enable, write-one-to-clear, set winning over a
       same-edge clear, ``irq_o`` one clock after cause or enable; back-to-back blocks with
       an unmapped access inside, the cycle-abort rule (an aborted commit stands)
   * - test_reset: reset_in_sequences, reset_in_write_pair
     - cold and warm resets in a host clear, in the cold clear and in a check; a reset
       between the halves of a write (old word kept, high half refused, capture emptied);
       a transfer held through a reset taken at the first edge after it
   * - test_random: random_streams
     - six named seeds (forge, hearth, obsidian, kiln, marble, nickel; hearth and kiln
       from a warm start on random storage, the others from a cold start) of 4,000
       operations each: memory halves over every word, CSR writes and reads, commands,
       injection, partial, unmapped and out-of-range accesses, planted single, double,
       stuck and swapped entries, power-fail warnings, resets at random clocks with held
       transfers, reads cancelled in their answer clock; each stream counts its mix from
       the model's accepted transfers, fails outside the bounds of `Verification plan`_
       and prints it

.. list-table:: bound checkers (``tests/kam/checkers/``, ``tests/common/checkers/``)
   :header-rows: 1
   :widths: 26 74

   * - checker
     - asserts at every clock
   * - pkam_ctrl_checker
     - no storage write at a reset or in LOCKED; the state after a reset (CLEAR after
       ``por_i``, CHECK after ``rst_i``); host commits and write-backs only in READY; one
       writer per edge and no write without a writer; write-backs write the decoder's
       codeword to the entry the read tag names; the read tag and the fetch index against
       the checker's own copy of the storage-port table; check counts, host decodes and
       scrub completions only for their own owner; ``grant`` never with ``host_sel`` and a
       host fetch reading ``host_idx``; the grant and completion rules; the scrubber
       running exactly in READY, its pointer at most WORDS; LOCKED left only by a reset and
       entered at the lock edge, no READY or MEMORY_LOST cause at it; legal state changes;
       the step at most WORDS + 1; the clear writing the signature entry invalid first,
       every word cleared and the signature last; a sequence ending only at its last step;
       READY after a check only with nothing uncorrectable seen and a good signature,
       MEMORY_LOST otherwise
   * - pkam_code_checker
     - every storage write a codeword in the stored form of the entry written (a commit's
       after taking off its injection mask); the encoder's output the stored form of its
       entry; a commit writing all 72 bits of ``host_idx`` at its edge; the decoder's
       syndrome and verdict (single only for a column syndrome, never with uncorr) against
       the checker's own code on the read register; the corrected word in stored form,
       one bit away from the read word for a single error and equal to it otherwise
   * - pkam_port_checker
     - ACK and ERR exclusive; every response exactly one clock after its accepted request,
       a memory-window read's fetch clock not counted as one (so two wait states for those
       reads, one for every other transfer); ERR with data 0; the strobe decode
       (``host_sel``, ``host_fetch``) as the cycle model's; the master holding a read from
       its fetch clock to its answer clock; every output 0 after a reset edge
   * - pcom_wb_checker
     - the family's front-end rules on the bus and ``pcom_reg_if``, on the strobe the front
       end sees (held back in a read's fetch clock)
   * - pkam_formal_twins
     - the ten properties of `Formal proofs`_ as concurrent assertions
   * - pkam_cover_points
     - no assertion: the 49 cover points of the plan as labelled cover properties with a
       sticky hit vector the bench reads after each test

Measured by ``make test-kam`` (one run; ``irq_o``, the bus and the storage access), against
the figures this chapter specifies:

=================================== =================== ======================
figure                              measured, WORDS =   specified, WORDS =
                                    8 / 32 / 64         8 / 32 / 64
=================================== =================== ======================
clear, R to READY                   10 / 34 / 66        10 / 34 / 66
check passed, R to READY            10 / 34 / 66        10 / 34 / 66
check failed, R to READY            20 / 68 / 132       20 / 68 / 132
memory-window read wait states      2                   2
wait states of every other transfer 1                   1
back-to-back memory-window reads    one per 3 clocks    one per 3 clocks
POWER_FAIL after E0                 2                   2
grace time at reset (L - T)         4,000               4,000
scrub round at I = 4 / 12 / 24      38 / 398 / 1,562    (WORDS + 1) * I + 2: 38 / 398 / 1,562
=================================== =================== ======================

The wait states are those of every transfer of every test: the bench's master fails any
response that is not at the request's count. The sequence lengths are ``clear_clocks``,
``check_clocks`` and ``failed_check_to_ready`` on the PASS lines of ``cold_start``,
``warm_keep`` and ``warm_lost``; the power-fail figures ``pf_cause_after_E0`` and
``grace_clocks`` of ``power_fail_grace``; the scrub round (WORDS + 1 entries at the test's
random interval I) ``scrub_round_clocks`` of ``scrub_timing``.

Random streams, as printed by ``random_streams`` in the same run (six seeds at each WORDS,
each 4,000 operations):

=============================================== ============== ============== ==============
per stream, least .. most over the six seeds    WORDS = 8      WORDS = 32     WORDS = 64
=============================================== ============== ============== ==============
Wishbone transfers                              6,642 .. 6,706 6,654 .. 6,703 6,659 .. 6,706
accepted reads plus commits (bound: >= 60%)     65% .. 66%     65% .. 66%     66%
reads among them (bound: 30% .. 70%)            61% .. 62%     61% .. 62%     61% .. 62%
transfers answered ERR (bound: <= 15%)          3% .. 4%       3%             3%
CSR accesses (bound: <= 25%)                    4% .. 5%       4% .. 5%       4% .. 5%
resets plus warnings (bound: <= 20)             7 .. 16        7 .. 16        6 .. 18
planted single errors (bound: >= 20)            102 .. 148     102 .. 138     107 .. 138
planted double, stuck, swapped (bound: >= 3)    34 .. 41       31 .. 43       29 .. 39
=============================================== ============== ============== ==============

Every word was both committed and read in every stream (the test fails otherwise).

``make test-kam`` on this revision's RTL: 96 PASS, 0 FAIL (31 tests and the cover-point
line at each of WORDS 8, 32 and 64); ``kam.cover_points`` hit 49 of 49 at every WORDS.
Faults planted in copies of the RTL against the formal properties and their twins are
described under `Formal proofs`_. Not given here: code coverage of this block
(``make coverage``).

Formal proofs
~~~~~~~~~~~~~

``make formal-kam`` (and ``make formal``) runs ``tests/kam/formal/top.sby``: the whole
``pundit_kam`` with ``pkam_formal_props`` bound into it, one task per property and WORDS,
each an unbounded proof with ``abc pdr``.

* Free at every clock: every Wishbone input, ``por_i``, ``rst_i`` and ``pwr_fail_i``; free
  at the start: every flop, the storage and the read register included. The first clock
  has a reset, so the proofs cover every state reachable from a reset.
* Assumed: the classic master of the family chapter. A strobe with no response yet keeps
  CYC low or holds STB, the address, WE, the selects and (for a write) the data in the next
  clock; nothing holds the master after a reset edge.
* Not abstracted: the storage, the 64-bit data, the encoder and the decoder are the RTL's,
  at full width. For ``p_commit_whole``, "no other entry changes" is checked on one entry
  chosen freely at the start (a free constant), which stands for every entry.
* Expected codewords and the column test come from
  ``tests/kam/checkers/pkam_formal_twins_pkg.sv``, written from this chapter (the H
  matrix from its construction rule, the index-bit table, the pattern), not from
  ``pkam_pkg``.
* ``p_no_write_locked_reset`` is checked in reset clocks too; ``p_read_wait``,
  ``p_locked_sticky``, ``p_ready_clean_check`` and ``p_commit_whole`` look at the edge after
  a clock without reset and are checked in every clock; the others outside reset.
  ``p_tag_owner`` also asks owner HOST for the host's write-back.
* Three tasks also prove, in the same run, the lemmas their induction rests on, asserted
  and never assumed: ``ready_clean_check`` at both WORDS that in CHECK the controller's
  failure flag equals the checker flop (``l_check_failed``); ``commit_whole`` that the
  watched entry still holds its last value unless the last edge wrote it
  (``l_commit_kept``, over a checker flop) and that a commit's clock writes nothing but
  ``host_idx`` (``l_commit_one_write``).

=========================== ============ ============
property                    WORDS = 8    WORDS = 64
=========================== ============ ============
``p_no_write_locked_reset`` proved       proved
``p_commit_whole``          proved       not run
``p_clear_order``           proved       proved
``p_scrub_yields``          proved       proved
``p_ready_clean_check``     proved       proved
``p_one_writer``            proved       proved
``p_locked_sticky``         proved       proved
``p_verdict``               proved       proved
``p_tag_owner``             proved       proved
``p_read_wait``             proved       proved
=========================== ============ ============

``p_commit_whole`` at WORDS = 64 is not one of the tasks: there the solver blocks the
committed and the watched entry one entry and bit pair at a time and did not finish in
five minutes. At WORDS = 8 abc pdr still ends with about 3,300 clauses with the lemmas
(about 5,000 without, one run each); the invariant it found without them, dumped and
decoded, is mostly the property restated per entry and bit, so
this task stays the slowest. Two runs of ``make formal-kam FORMAL_JOBS=3`` on a shared
eight-core machine: 19 of 19 PASS in 2 min 16 s and 2 min 41 s; wall-clock 134 and 160 s
for ``p_commit_whole``, 14 and 16 s for ``p_ready_clean_check`` at WORDS = 64, 4 to 16 s
for each other task. abc pdr's run time varies between runs and with the load.

Each proof was also run on a copy of the RTL with one deliberate fault for its property
(a write at a reset edge, the injection mask dropped, the clear not invalidating the
signature first, a scrub fetch over a host strobe, the check verdict forgetting earlier
uncorrectable entries, a scrub completing over a commit, LOCKED left for READY, every
non-zero syndrome uncorrectable, check counts without the CHECK owner, a memory read held
forever): nine ended in a counterexample; the scrub completing over a commit ran out of
time without one (its first failure lies deep, after the clear, a SCRUB write, a staged
half and a granted scrub), and its twin fired in ``make test-kam`` on the same copy.

Twins: ``tests/kam/checkers/pkam_formal_twins.sv``, bound by
``pkam_formal_twins_bind.sv``, states the ten properties as concurrent SVA (no ``or``,
``within`` or ``[->N]``), compiled into every ``make test-kam`` binary at WORDS 8, 32 and
64. On the copies with a scrub completing over a commit and with a read held forever, the
WORDS = 8 binary's twins ``p_one_writer`` and ``p_read_wait`` fired.

Mutants
~~~~~~~

``make mutants-kam`` (and ``make mutants``) runs ``tests/kam/mutants.tsv``: 30 deliberate
one-line faults, each applied by ``tests/mutants/run_mutants.py`` to a copy of the tree in
the build folder, never to the RTL, and run there against one named test of the WORDS = 8
binary (``--test NAME``, random initial state); the unmutated binary first passes every
test the table names.

* Candidates: the statement lines of ``rtl/kam/`` and ``pcom_wb_front`` (not the package
  or the interfaces), 280 control (sequencing, handshakes, address, refusal and command
  decodes, verdicts) and 94 datapath (data words, check bytes, CSR fields, counters).
* Draw: once, with ``shuf`` and the random source ``kam-release-draw``, per unit and class
  by the quotas of ``run_mutants.py --quotas``. Control: ctrl 3, regs 4, pfmon 2, scrub 2,
  dec, store, top and wb_front 1 each. Datapath: regs 7, ctrl 2, dec 2, store 2, enc 1,
  wb_front 1. The table's header gives the commands.
* Result: killed 30 of 30, none equivalent, none waived. 28 by a test comparison (the model
  against the ports and the storage, or a test's expected value), 2 by the bound
  ``pkam_code_checker`` (an off-by-one H column in the decoder's match, the verdict
  assertion; the decoder's check mask taken for the next entry, the syndrome assertion).
  No fault survived its test, so no test was added for one.

``make MUTANTS_JOBS=3 mutants-kam`` took 19.5 minutes wall-clock (three mutants at a time,
two compile jobs each, on a shared eight-core machine; the default is six at a time).

Gate level
~~~~~~~~~~

``make gls-kam`` (outside the per-landing checks, after ``make pnr-kam``; ``PNR_KAM_DIR``
names another run) simulates that run's synthesized netlist in Icarus on the platform's
standard-cell models with ``flow/kam/pkam_gls_tb.sv``, at WORDS = 64. From X, with
``por_i`` and ``rst_i`` both high for four edges, every output (ACK, ERR, ``irq_o`` and
``wb_dat_o``) must be 0 and then known at every clock; the storage is not required to be
known before the clear. Then, against this chapter's values: STATUS CLEAR and COLD during
the clear, ``irq_o`` (READY enabled) high exactly at R + WORDS + 3; every word reads 0 with
ACK, COUNTS 0 and IRQ_CAUSE READY alone; two 64-bit commits read back, every memory-window
read with two wait states and every other access with one; a warm start (``rst_i`` alone):
a memory read in the check answered ERR, STATUS CHECK and KEPT, ``irq_o`` at R + WORDS + 3,
both words kept, COUNTS 0, no MEMORY_LOST. ``make gls-kam`` on the synthesized netlist
(``1_2_yosys.v``, 28,696 cells) of the ``make pnr-kam`` run under `Physical`_, this RTL:
``PASS gls-kam`` (reset from X, cold start clear, commit and read, warm start).

Physical
--------

``make pnr-kam`` takes the block through the stock OpenROAD flow scripts on ASAP7 with
``flow/kam/config.mk`` and ``flow/kam/constraint.sdc``, in ``$(BUILD)/pnr-kam``. Like
pundit_calc's ``make pnr`` it is not one of the per-landing checks, and it passes only on the
figures it reads from the finished run (setup and hold slack, router DRC count, unrouted
nets), not on the flow's exit status.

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
     - on every input but the clock, ``por_i``, ``rst_i`` and ``pwr_fail_i`` included, and
       on every output: latest arrival (``-max``) 500 ps, a fifth of the period; earliest
       arrival (``-min``) 0 ps at the inputs, as the partner's flop in the same clock may
       change right after the edge, and -30 ps at the outputs, which must hold 30 ps past
       the edge for the receiving flop's hold (the platform's DFFHQNx1 needs up to about
       30 ps at the fast corner); no timing exceptions
   * - synthesis
     - slang front end, ``-noabc``, the platform's adder map emptied, as for pundit_calc
   * - floorplan
     - standard cells only (the storage is 4,680 flops behind its wrapper); a square core
       at 40% utilisation of the synthesized area, placement density 0.6

In the run of the RTL with the combinational read port, the path that set the clock ran in
one clock from a memory-window address through the port select, the 65-entry read mux, the
syndrome trees, the column match and the verdict to the write enable of the entry written
back. The read register of this chapter cuts it: the fetch path ends at the read register
(port select and read mux), the decode path starts there (syndrome, verdict, write-back
enable and data, response), and the write-back index is the registered ``code_idx``, so no
path runs from a port through both the mux and the decoder.

One run of ``make pnr-kam`` on this RTL (the registered read port), under the port ``-min``
delays above, to the end; its verdict: ``pnr-kam: setup WC +380.3 ps, hold BC +50.6 ps, DRC
0, unrouted nets 0 of 27585, cells 28696 synthesized, 29253 laid out``, then ``PASS
pnr-kam``. Each worst slack is the worst over both corners, the corner named that of its
worst path. Figures from its final reports (``6_finish.rpt``, ``synth_stat.txt``, the stage
metrics, the clock-tree stage's and the detailed router's logs), with extracted parasitics:

============================== ==========================================================
figure                         value
============================== ==========================================================
worst setup slack, WC          +380.3 ps, TNS 0 (minimum period 2119.7 ps, 471.8 MHz)
register to register, WC       +792.8 ps
worst hold slack, BC           +50.6 ps, TNS 0 (a register-to-register path)
setup and hold violations      0 and 0
hold buffers                   825, after clock-tree synthesis (2,733 endpoints); none
                               after global route
router DRC violations          0 after the last of 5 iterations
antenna violations             0
nets routed                    27,585 of 27,585 (global and detailed route)
standard cells                 28,696 synthesized (4,013 um^2); 29,253 laid out (5,061
                               flops, 1,484 tap cells), 4,110 um^2 at 41.1% of a
                               9,996 um^2 core, on a 104.2 um square die (10,850 um^2)
slew, capacitance, fanout      no violation
============================== ==========================================================

The worst setup path starts at ``wb_we_i`` (500 ps input delay) and runs through 15 hold
buffers (475 ps of the path) and its input buffer, the controller's write enable and write
choice (commit or write-back, by the read tag's owner and the state) and the write port's
buffer tree (four buffers of 46 to 81 loads each) to a storage flop
(``u_store.entries[639]``). The worst register-to-register setup path is the decode path:
from the read register (``u_store.store_port.rd_code[51]``) through the syndrome trees and
the verdict to the write-back of a storage flop (``u_store.entries[3971]``). The worst hold
path is register to register, the load-enable loop of a bit of the UNCORR count
(``u_regs.uncorr_q[4]`` to itself); every hold path at a port has more slack after the
hold repair: an input may change at the edge (0 ps) while the clock reaches the flops
about 120 ps later at the fast corner, so the repair pads the short input paths, and those
buffers also lengthen ``wb_we_i``'s path at the slow corner. The run of the RTL with the
combinational read port, before the port ``-min`` delays, gave +143 ps setup, +50 ps hold
and 27,717 cells. This run's synthesized netlist passes ``make gls-kam`` (`Gate level`_).
Not yet run: a layout at WORDS = 8 or 32.
