Memories (qh_ram_1rw, qh_ram_1r1w, qh_fifo)
===========================================

Every RAM in the block is reached through one of two wrappers, ``qh_ram_1rw``
(one port, read or write) and ``qh_ram_1r1w`` (one read port and one write
port). The FIFO ``qh_fifo`` is built on the second. Each wrapper has a
behavioural model, used by default, and an ASAP7 build selected with the
``QH_ASAP7`` define, in which it tiles the platform's memory macros. An array
of 4,096 bits or less is built from flops in both builds.

Single-port RAM
---------------

``qh_ram_1rw #(.Width(W), .Depth(D))``

======== ========= ================== ===========================================
port     direction width              use
======== ========= ================== ===========================================
clk      in        1                  clock
en       in        1                  access in this cycle
we       in        1                  write when ``en`` is high, read otherwise
addr     in        $clog2(D)          row
wdata    in        W                  write data
rdata    out       W                  read data
======== ========= ================== ===========================================

A read (``en`` high, ``we`` low) returns its row on ``rdata`` in the next
cycle. ``rdata`` then holds until the next read, through writes and idle
cycles. A write does not change ``rdata``. There is no reset, and the contents
after power-up are undefined. ``Depth`` must be at least 2.

Two-port RAM
------------

``qh_ram_1r1w #(.Width(W), .Depth(D))``

======== ========= ================== ===========================================
port     direction width              use
======== ========= ================== ===========================================
clk      in        1                  clock
re       in        1                  read in this cycle
raddr    in        $clog2(D)          read row
rdata    out       W                  read data
we       in        1                  write in this cycle
waddr    in        $clog2(D)          write row
wdata    in        W                  write data
======== ========= ================== ===========================================

A read returns its row in the cycle after ``re``, and ``rdata`` holds until the
next read. A read and a write of different rows in one cycle are independent.
A read of the row written in the same cycle returns undefined data (random in
simulation with ``--x-assign unique``), so the user forwards the written value
where it needs it.

FIFO
----

``qh_fifo #(.Width(W), .Depth(D))``

======== ========= ================== ===========================================
port     direction width              use
======== ========= ================== ===========================================
clk      in        1                  clock
rst_n    in        1                  synchronous reset, active low
push     in        1                  write ``wdata``, only while ``full`` is low
wdata    in        W                  entry to write
full     out       1                  ``count`` equals ``Depth``
pop      in        1                  remove the head, only while ``empty`` is low
rdata    out       W                  head entry, valid while ``empty`` is low
empty    out       1                  no entry
count    out       $clog2(D+1)        entries held
======== ========= ================== ===========================================

The FIFO is show-ahead. An entry pushed into an empty FIFO is on ``rdata``, and
``empty`` is low, in the next cycle. A push and a pop may happen in the same
cycle, also when the FIFO holds a single entry, so the FIFO sustains one entry
a cycle in and out. ``count`` changes in the cycle after
the push or pop. Reset empties the FIFO, and the entries themselves are not
reset.

When ``W * D`` is 4,096 bits or less the entries are flops and ``rdata`` is a
multiplexer on the read pointer. Above that the entries are kept in a
``qh_ram_1r1w`` of ``D`` rows. The head is then either in the RAM's output
register, read as soon as the previous head leaves, or in a read-ahead register
that takes an entry pushed while the FIFO is empty or its last entry is being
popped. The RAM is only read at rows written in earlier cycles, so the two
ports never meet on one row. The checker ``qh_fifo_checker`` is bound to every
instance and asserts that ``push`` is low while ``full`` is high and ``pop`` is
low while ``empty`` is high, as well as the count, flag and head-stability
rules above.

ASAP7 mapping
-------------

With ``QH_ASAP7`` defined, an array over 4,096 bits is tiled from these
macros. Their pins are those of the platform's LEF and Liberty views.

=================== ===== ===== ========= =====================================
macro               rows  bits  ports     pins
=================== ===== ===== ========= =====================================
fakeram7_256x256    256   256   1RW       clk, ce_in, we_in, addr_in, wd_in,
                                          rd_out
fakeram_256x128     256   128   1RW       as above
fakeram7_128x64     128   64    1RW       as above
fakeram7_256x32     256   32    1RW       as above
fakeregfile_128x64  128   64    1R1W      rclk, ren_in, raddr_in, rdata_out,
                                          wclk, wen_in, waddr_in, wdata_in,
                                          wmask_in
fakeregfile_32x46   32    46    1R1W      as above
=================== ===== ===== ========= =====================================

``qh_ram_1rw`` uses one macro type per instance. It takes the type that needs
the fewest bits once width and depth are padded to whole macros, and on a tie
the one with fewer instances. The array is then ``ceil(W / width)`` macros
wide and ``ceil(D / rows)`` macros deep. Write data is zero-padded to the full
tile width, only the row of macros that holds the address is enabled, and a
row select registered on each read picks the output of that row. The unused
bits of the last column are left unconnected.

``qh_ram_1r1w`` splits the depth into up to three aligned segments: whole
128-row blocks of ``fakeregfile_128x64``, then 32-row blocks of
``fakeregfile_32x46``, then a tail of fewer than 32 rows in flops when the tail
holds 4,096 bits or less (otherwise the tail takes one more 32-row block). The
number of 128-row blocks is the depth rounded down or up to 128, or zero,
whichever gives the fewest bits. The write mask is tied high, and a registered
segment and block select picks the read data.

The wrappers rely on two properties of the macros, which the simulation models
have: a 1RW macro keeps ``rd_out`` through write and idle cycles, and a 1R1W
macro keeps ``rdata_out`` while ``ren_in`` is low. The models are in
``rtl/asap7/`` (file list ``rtl/asap7/models.f``) and are used only to simulate
the ``QH_ASAP7`` build. Synthesis takes the macros as black boxes from the
platform's views.

Storage
-------

The block's RAM instances map as follows. Padding is counted, and flop arrays
below 4,096 bits are not.

=============================== ====== ============ ====================================== ==========
memory                          unit   wrapper      ASAP7 macros                           bits
=============================== ====== ============ ====================================== ==========
quiescent weights, 4 x 256x1536 wstore qh_ram_1rw   4 x 6 fakeram7_256x256                 1,572,864
projected banks, 256x1536       wstore qh_ram_1rw   6 fakeram7_256x256                     393,216
shift table, 256x32             wstore qh_ram_1rw   1 fakeram7_256x32                      8,192
snapshot halves, 2 x 128x128    ingest qh_ram_1rw   2 x 2 fakeram7_128x64                  32,768
accumulators, 1056x1024         acm    qh_ram_1r1w  128 fakeregfile_128x64,                1,082,432
                                                    23 fakeregfile_32x46
output FIFO, 1536x64            bf     qh_fifo      12 fakeregfile_128x64                  98,304
triangle, 32x576                bfp    qh_ram_1r1w  13 fakeregfile_32x46                   19,136
warm-start Q, 1024x128          mgs    qh_ram_1rw   4 fakeram_256x128                      131,072
=============================== ====== ============ ====================================== ==========

Together with the flop arrays over 4,096 bits listed in the Quahog-RFI
architecture (the channel write staging of 6,176 bits and the V and Z vector
files of 9,216 bits) and the two eigenvalue arrays of ``qh_regs`` (8,320 bits,
live and statistics copy), the total is 3,361,696 bits against the limit of
3,400,000 bits. ``make storage`` counts 8,352 bits less, because the staging
shift word and the two eigenvalue arrays, which are split between two result
banks, are each a variable below the line (synthesis document, section
Storage).

Verification
------------

The testbench ``dv/unit/mem/tb_qh_mem.sv`` runs random traffic through one
instance of every wrapper size the block uses, and of a few sizes that reach
the wrappers' flop arrays, flop tail and padding, and compares every read and
every FIFO head with a model in the testbench.

=================== ============ =========== =====================================
instance            wrapper      rows x bits memory
=================== ============ =========== =====================================
u_1rw_weights       qh_ram_1rw   256x1536    quiescent weights, projected banks
u_1rw_shift         qh_ram_1rw   256x32      shift table
u_1rw_snapshot      qh_ram_1rw   128x128     snapshot halves
u_1rw_warm          qh_ram_1rw   1024x128    warm-start Q
u_1r1w_acc          qh_ram_1r1w  1056x1024   accumulators
u_1r1w_triangle     qh_ram_1r1w  32x576      triangle
u_1r1w_out          qh_ram_1r1w  1536x64     RAM of the output FIFO
u_fifo_out          qh_fifo      1536x64     output FIFO
u_fifo_mark         qh_fifo      129x9       marker FIFO of ``qh_bf_out`` (flops)
u_fifo_entry        qh_fifo      5x37        entry FIFO of each ``qh_mvu_tri``
                                             lane (flops)
u_1rw_odd           qh_ram_1rw   300x100     wrapper corner: padded last column
u_1rw_flops         qh_ram_1rw   16x16       wrapper corner: flop array
u_1r1w_odd          qh_ram_1r1w  200x50      wrapper corner: flop tail
u_1r1w_flops        qh_ram_1r1w  64x8        wrapper corner: flop array
u_fifo_ram          qh_fifo      64x70       wrapper corner
u_fifo_odd          qh_fifo      100x50      wrapper corner
u_fifo_two          qh_fifo      2x2100      wrapper corner: two entries
=================== ============ =========== =====================================

The FIFOs alternate fill, drain and mixed phases, and the output, marker and
entry FIFOs must each have been full at least once by the end of the run. The run is reset once after 60,000
cycles and continues for another 15,000. ``make build/unit/mem/passed`` runs
the testbench with the behavioural models, and
``make build/unit/mem_asap7/passed`` runs it with ``QH_ASAP7`` and the macro
models. Both are part of ``make test`` and ``make coverage``.

A RAM of a new size must be added to the testbench. The constant functions that choose the ASAP7 tiling
run only at elaboration and are excluded from the coverage figures
(``dv/coverage/exclusions.txt``).

The RAM instance counts of the storage table were read back from the tiling
parameters of an elaborated ``QH_ASAP7`` build.
