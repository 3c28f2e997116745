Thrips-AER common blocks and memories
=====================================

Every unit builds its queues, checksums and arrays from a small set of
common modules in ``rtl/common``. Arrays are never written as flop arrays
inside a unit. They go through ``thr_ram_1p``, ``thr_ram_1r1w`` or
``thr_ecc_ram``, which keep small arrays in flops and place larger ones
on the ASAP7 SRAM and register-file macros. All modules run on ``clk_i``
and reset on ``rst_ni`` (active low, asynchronous) where they have state
that needs a reset. Parameters are ``int unsigned`` unless stated.

FIFO
----

``thr_fifo #(WIDTH, DEPTH)`` is a flop FIFO with first-word fall-through.
``DEPTH`` can be any value from 2 up and need not be a power of two.

=============== ====== ======================== ======================================
Port            Dir    Width                    Meaning
=============== ====== ======================== ======================================
push_valid_i    in     1                        Push request
push_ready_o    out    1                        Low when the FIFO is full
push_data_i     in     WIDTH                    Pushed word
pop_valid_o     out    1                        High while the FIFO holds a word
pop_ready_i     in     1                        Pop request
pop_data_o      out    WIDTH                    Oldest word, valid while pop_valid_o
count_o         out    $clog2(DEPTH+1)          Words held
=============== ====== ======================== ======================================

A push is accepted when ``push_valid_i && push_ready_o`` and a pop when
``pop_valid_o && pop_ready_i``. ``push_ready_o`` depends only on the fill
level, so a push to a full FIFO is refused even when a pop is taken in the
same cycle. A push and a pop in one cycle are both taken when the FIFO is
neither empty nor full. A word pushed into an empty FIFO is seen on
``pop_data_o`` in the next cycle. Reset empties the FIFO.

The storage is ``WIDTH * DEPTH`` flops. A queue of more than 4,096 bits
is built on a RAM wrapper instead.

CRC-32 step
-----------

``thr_crc32_step #(BYTES)`` is a combinational update of the reflected
CRC-32 of zlib (polynomial ``0xEDB88320``). Byte 0 (``data_i[7:0]``) is
processed first, and every byte least significant bit first.

======== ====== ========== =====================================
Port     Dir    Width      Meaning
======== ====== ========== =====================================
crc_i    in     32         CRC register before the bytes
data_i   in     8*BYTES    Bytes, byte 0 in the low bits
crc_o    out    32         CRC register after the bytes
======== ====== ========== =====================================

The ports carry the raw register. For a message ``m`` of whole steps,
``zlib.crc32(m)`` equals the last ``crc_o`` inverted when the first
``crc_i`` is ``0xFFFFFFFF``. The recurrence is unrolled in the RTL and
synthesizes to a flat XOR network. Registers between steps belong to the
user.

SECDED code
-----------

``thr_secded_enc #(DATA_W)`` and ``thr_secded_dec #(DATA_W)`` implement a
Hsiao single-error-correcting, double-error-detecting code for 1 to 64
data bits. Both are combinational.

The code word is ``{check, data}``, with the data bits in place at the
bottom. Data bit ``i`` has a column of odd weight (3, 5 or 7) in the
parity-check matrix. The columns are taken in order of weight, and within
one weight in increasing numeric value, so that the lightest columns are
used first. Check bit ``j`` is the XOR of every data bit whose column has
bit ``j`` set. The code is linear without inversion, so an all-zero data
word encodes to an all-zero code word and a cleared RAM reads as a valid
zero.

The number of check bits is given by the macro
``THR_SECDED_CHECK_W(width)`` in ``rtl/common/thr_ecc.svh``, and the code
width by ``THR_SECDED_CODE_W(width)``. Both modules also publish
``CHECK_W`` and ``CODE_W`` as local parameters.

============ ==========
Data bits    Check bits
============ ==========
1            3
2 to 4       4
5 to 11      5
12 to 26     6
27 to 56     7
57 to 64     8
============ ==========

Note that 57 data bits would fit in 7 check bits. They take 8, so that
every data width from 57 to 64 has a code width of the data width plus 8.

=========== ====== ================ ===============================================
Port        Dir    Width            Meaning
=========== ====== ================ ===============================================
data_i      in     DATA_W           Encoder input
code_o      out    CODE_W           Encoder output
code_i      in     CODE_W           Decoder input
data_o      out    DATA_W           Corrected data
err_cor_o   out    1                One bit was in error and has been corrected
err_unc_o   out    1                An error that cannot be corrected was found
=========== ====== ================ ===============================================

The decoder computes the syndrome as the stored check bits XOR the check
bits of the received data. A zero syndrome is a clean word. A syndrome
equal to a data column flips that data bit, and a syndrome of weight one
is an error in a check bit. Both raise ``err_cor_o``. Every other nonzero
syndrome raises ``err_unc_o`` and leaves the data uncorrected. Every
double error gives an even, nonzero syndrome and is detected.

RAM wrappers
------------

``thr_ram_1p #(WORDS, WIDTH)`` is a single-port array and
``thr_ram_1r1w #(WORDS, WIDTH)`` has one read and one write port. Neither
has a write mask or a reset, and the contents are undefined until written.
``WORDS`` must be 2 or more. An address of ``WORDS`` or above is illegal
and is asserted against.

======== ====== ================= ===========================================
Port     Dir    Width             Meaning (``thr_ram_1p``)
======== ====== ================= ===========================================
clk_i    in     1                 Clock
req_i    in     1                 Access request
we_i     in     1                 Write when high, read when low
addr_i   in     $clog2(WORDS)     Word address
wdata_i  in     WIDTH             Write data
rdata_o  out    WIDTH             Read data
======== ====== ================= ===========================================

======== ====== ================= ===========================================
Port     Dir    Width             Meaning (``thr_ram_1r1w``)
======== ====== ================= ===========================================
clk_i    in     1                 Clock
re_i     in     1                 Read request
raddr_i  in     $clog2(WORDS)     Read address
rdata_o  out    WIDTH             Read data
we_i     in     1                 Write request
waddr_i  in     $clog2(WORDS)     Write address
wdata_i  in     WIDTH             Write data
======== ====== ================= ===========================================

Read latency is one cycle. The word read in cycle *n* is on ``rdata_o``
in cycle *n+1* and is held there until the next read, whatever writes
come in between. In ``thr_ram_1r1w`` a read and a write of the same
address in one cycle return the old word, so a user that needs the new
one must forward it. Before the first read ``rdata_o`` is undefined.

An array of at most 4,096 bits is kept in flops. A larger one is tiled
from one macro type. Single-port arrays use the ``fakeram7_*`` and
``fakeram_*`` macros, and one-read, one-write arrays use the
``fakeregfile_*`` macros. For every macro of the right kind the wrapper
computes how many rows (in depth) and columns (in width) it needs, and
the area of that tiling with a 2 um placement halo around every macro.
The tiling of least area is built. The halo is counted so that a few
large macros win over many small ones of nearly the same bit area. Unused
bits of the last column are written as zero and never read. Words of the
last row past ``WORDS`` are never addressed.

The low address bits select the word inside a macro and the high bits
select the row. The row of a read is registered and steers a row
multiplexer behind the macros, followed by the hold register that keeps
``rdata_o`` stable. The row select gates the macro enable, so only one
row of macros is active in a cycle.

The shapes used in the design map as follows.

====== ================== ===================== ====== ======= ======
Kind   Shape              Macro                 Rows   Columns Macros
====== ================== ===================== ====== ======= ======
1p     4096 x 72          fakeram7_2048x39      2      2       4
1p     2048 x 288         fakeram7_2048x39      1      8       8
1p     1024 x 288         fakeram_256x64        4      5       20
1p     256 x 72           fakeram7_256x32       1      3       3
1p     2048 x 17 to 24    fakeram7_2048x39      1      1       1
1p     2048 x 12 to 16    fakeram_512x8         4      2       8
1p     1024 x 17 to 24    fakeram_512x8         2      3       6
1p     1024 x 12 to 16    fakeram_512x8         2      2       4
1r1w   2048 x 129 to 144  fakeregfile_128x64    16     3       48
1r1w   2048 x 65 to 128   fakeregfile_128x64    16     2       32
1r1w   2048 x 64          fakeregfile_128x64    16     1       16
1r1w   512 x 9 to 16      fakeregfile_128x64    4      1       4
1r1w   64 x 577 to 600    fakeregfile_64x64     1      10      10
1r1w   64 x 560 to 576    fakeregfile_64x64     1      9       9
====== ================== ===================== ====== ======= ======

The macro and the instance count come from elaborating every width of
each range with Verilator.

Macro timing and models
-----------------------

The Liberty files of all 18 macros give a synchronous read, with a
``rising_edge`` arc from the clock to the read data of 218 ps and a
setup time of 50 ps on the address, enable and data pins. Read data is
therefore valid one cycle after the request, which the wrappers rely on.
Note that these Liberty files use a time unit of 1 ns.

The macros come without usable simulation models. ``rtl/macros`` holds a
model for each, with the macro's own module and pin names, built on two
common models. The Liberty files do not say what the outputs do during a
write or an idle cycle, so the models make the following choices.

* A single-port macro passes the write data to ``rd_out`` during a write
  and holds ``rd_out`` when not enabled. The wrapper keeps its own copy of
  the last read, so it does not depend on either.
* A register-file macro returns the old word when the address being
  written is read at the same clock edge, and holds ``rdata_out`` when
  ``ren_in`` is low.
* ``wmask_in`` is taken as active high and is tied to all ones.

The last two are assumptions about the macros that their Liberty files do
not settle. Synthesis reads the Liberty files, and the models serve
simulation and the elaboration check only.

ECC RAM
-------

``thr_ecc_ram #(WORDS, WIDTH, bit TWO_PORT = 0)`` stores every word as
SECDED code words, one per 64-bit slice of the data. The last slice holds
the remaining ``WIDTH mod 64`` bits when ``WIDTH`` is not a multiple of
64. The code word of the whole entry is the slice code words placed side
by side, slice 0 at the bottom. Its width is given by
``THR_ECC_CODE_W(width)`` in ``rtl/common/thr_ecc.svh`` and published as
the local parameter ``CODE_W``. For example, 64 bits take 72, 72 bits
take 85 and 39 bits take 46. With ``TWO_PORT = 0`` the array is a
``thr_ram_1p``, and with ``TWO_PORT = 1`` a ``thr_ram_1r1w``.

=========== ====== ================= ==============================================
Port        Dir    Width             Meaning
=========== ====== ================= ==============================================
clk_i       in     1                 Clock
rst_ni      in     1                 Asynchronous reset, active low
init_done_o out    1                 High once the init sweep has finished
rd_req_i    in     1                 Read request
rd_addr_i   in     $clog2(WORDS)     Read address
rd_data_o   out    WIDTH             Corrected read data
wr_req_i    in     1                 Write request
wr_addr_i   in     $clog2(WORDS)     Write address
wr_data_i   in     WIDTH             Write data
err_cor_o   out    1                 The read word had a corrected error
err_unc_o   out    1                 The read word had an uncorrectable error
err_addr_o  out    $clog2(WORDS)     Address of the read word
inj_arm_i   in     1                 An error injection request is armed
inj_two_i   in     1                 Flip two bits instead of one
inj_done_o  out    1                 Pulse, the armed request was applied
=========== ====== ================= ==============================================

A read in cycle *n* gives the corrected data on ``rd_data_o`` in cycle
*n+1*. ``err_cor_o`` and ``err_unc_o`` are pulses in that same cycle, and
``err_addr_o`` holds the address of that read. The two flags can both be
high when one slice was corrected and another was not. The decoders sit
between the array output and ``rd_data_o`` with no register in between.

Error injection
~~~~~~~~~~~~~~~

While ``inj_arm_i`` is high, the first write flips data bit 0 of slice 0
in its code word, or data bits 0 and 1 when ``inj_two_i`` is high.
``inj_done_o`` pulses in the cycle after that write. A single flip gives
a corrected error on every later read of the word until it is written
again, and a double flip gives an uncorrectable error. Later writes are
left alone until ``inj_arm_i`` has been low for at least one cycle,
because the arm input usually stays high for a few cycles while the done
pulse travels back to the registers. The init sweep is never hit. In the
product the arm input comes from the ``ECC_INJECT`` register (Registers,
Error injection, in the interface specification).

After reset the wrapper runs an init sweep that writes the all-zero code
word to addresses 0 to ``WORDS - 1``, one per cycle. ``init_done_o``
rises ``WORDS`` cycles after reset is released and stays high until the
next reset. Every word then reads as zero without an error.

Requests during the sweep are illegal. They are asserted against and
ignored. With ``TWO_PORT = 0`` a read and a write in the same cycle are
illegal as well. They are asserted against, and the write is done while
the read is dropped, so no read data or error flags follow. With
``TWO_PORT = 1`` a read and a write in one cycle are legal, and a read of
the address being written returns the old word.

Verification
------------

The cocotb tests in ``dv/tests/common`` run in the simulator through
``make test``.

================ ==============================================================
Module           Checks
================ ==============================================================
thr_fifo         Random push and pop with backpressure against a Python queue,
                 at depths 3 and 16, with full and empty seen, a refused push,
                 fill and drain, reset in mid-traffic and a push in the first
                 cycle after reset
thr_crc32_step   Single steps, chained steps and arbitrary start values against
                 Python's zlib, for 16 and 12 bytes
SECDED           Every single-bit error corrected and flagged, every double-bit
                 error detected on three words and 200 random pairs on five
                 more, linearity and the zero code word, for 64, 57, 39, 9 and
                 1 data bits
thr_ram_1p       Random reads and writes against a Python dict, read data held
                 across writes, at 64 x 32 (flops), 4096 x 72 and 1024 x 24
thr_ram_1r1w     As above with same-address read and write, at 64 x 32 (flops),
                 512 x 16 and 2048 x 144
thr_ecc_ram      Sweep length, zero reads, every single-bit flip corrected and
                 counted, double flips detected, error address, back-to-back
                 reads, armed injection of one and two bits on exactly one
                 write with its done pulse, reset in mid-traffic and a write
                 right after the sweep, at 64 x 64 and 1024 x 39 single-port,
                 32 x 100 and 512 x 72 two-port. The testbench forces the
                 internal flip mask to reach every code bit.
================ ==============================================================
