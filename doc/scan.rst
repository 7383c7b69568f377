Keypad, display and scan tick
=============================

Scan tick
---------

``pcalc_scan_tick`` counts 0 .. SCAN_DIV-1 in a 20-bit counter and raises ``tick`` for one
clock each time the count wraps, so ticks are exactly SCAN_DIV clocks apart (the listings'
scan_gen, section 5-4). The tick is high in the clock that ends at the SCAN_DIV-th edge
after the last reset edge, and every SCAN_DIV clocks after that. One instance feeds both
scanners.

Keypad
------

A 4-bit scan count addresses one key: bits 3..2 drive the row (``kp_row_o``, one-cold,
active low, registered), bits 1..0 select the column. ``kp_row_o`` changes at the tick
edge at which the scan count moves to another row. Columns enter through ``pcalc_sync2``,
the only place they are sampled. At each tick the scanner reads the addressed key
(pressed = its synchronized column low):

* released: the count advances by one and the 6-bit debounce counter reloads 63;
* pressed: the count holds, and the debounce counter counts down by one, holding at 1;
  when it reaches 2 the key is accepted.

So the count stops on the first pressed key in scan order, and a key is accepted at the
61st tick at which it is read pressed. Tick 1 of a press is the first tick at which the
scanner reads the key pressed; the ticks before the count arrives at it do not count.

::

   tick          1    2    3   ...   59   60   61   62   63 ...
   key read      P    P    P         P    P    P    P    P        (P = pressed)
   debounce 63   62   61   60  ...   4    3    2    1    1
   key_valid_o                                 ‾|_                 one key per press

Released at tick 60 (read released there) reloads 63 before reaching 2: no key. Any bounce
that shows the key released at a tick inside the window restarts it. Held for thousands of
ticks, the counter stays at 1 and no second key comes.

Key codes by scan position (the listings' code table):

======== == == == == == == == == == == == == == == == ==
position 0  1  2  3  4  5  6  7  8  9  10 11 12 13 14 15
code     1  2  3  C  4  5  6  D  7  8  9  E  A  0  B  F
======== == == == == == == == == == == == == == == == ==

On acceptance (the edge at which the debounce count reaches 2) ``key_valid_o`` is high for
one clock and ``key_code_o`` takes the code (it holds it until the next key); the key
register changes at the same edge. The key register takes the code and sets KEY_AVAIL; if
KEY_AVAIL was already set, KEY_OVERRUN is set too (sticky until the host clears it). A KEY
operation takes the key (clears KEY_AVAIL); a key accepted in the same clock as a take
stays available and is no overrun. The host's START clears KEY_AVAIL at its accepting edge
too, so a key left unread while the program was not running is dropped there; a key
accepted at that same edge replaces it, stays available and is no overrun, as at a take.
KEY_OVERRUN and the code are left as they are. A new overrun in the same clock as the
host's clear of KEY_OVERRUN wins, so none is lost.

Display
-------

A 2-bit digit counter advances at each tick. At the clock after a tick, ``disp_com_o``
selects the new digit (one-cold, active low, digit 0 on bit 0) and ``disp_seg_o`` shows its
code; both come from flops loaded on the same edge, so each digit is lit for exactly
SCAN_DIV clocks and nothing the sequencer or host does moves an edge.

========= ========= ======= =========
code      {g..a}    code    {g..a}
========= ========= ======= =========
0         0111111   6       1111101
1         0000110   7       0100111
2         1011011   8       1111111
3         1001111   9       1101111
4         1100110   1110    1000000 (minus)
5         1101101   others  0000000 (blank)
========= ========= ======= =========

The display register holds four codes, written by DSPS and DSPD. The segment flops load
from it only at a digit boundary, so a write shows from the first boundary after the
write's edge, never mid-digit; a write in the same clock as a tick shows from the boundary
after that one. Reset blanks the display register and starts at digit 0.
