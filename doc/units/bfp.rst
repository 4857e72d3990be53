Block floating point (qh_bfp)
=============================

``qh_bfp`` turns a closed window into the form the solver works on. When a
solve starts it reads the slot's 33 accumulator rows from ``qh_acm`` in
consecutive cycles, scales all 528 entries by one block exponent into 18+18-bit
mantissas, and writes them into the triangle store, 16 entries a row. It also
forms the exact trace and a zero flag, and then reports the matrix to
``qh_mgs``. ``qh_mvu`` reads the triangle through its own port.

Ports
-----

============= =========================== =========================================
port          modport                     use
============= =========================== =========================================
``clk``       input                       600 MHz clock
``rst_n``     input                       synchronous reset, active low
``close``     ``qh_close_if.sink``        close record, for its magnitude OR
``solve_req`` ``qh_solve_if.bfp``         solve start, job, ``reading`` flag
``acc``       ``qh_acc_rd_if.requester``  row reads from the accumulators
``matrix``    ``qh_matrix_if.bfp``        exponent, trace and zero of the stored matrix
``triangle``  ``qh_tri_if.bfp``           triangle row reads
============= =========================== =========================================

Operation
---------

At every ``close.valid`` the unit computes the block exponent and the zero flag
from ``close.info.mag_or`` and keeps them. ``solve_req.start`` must come in a
later cycle, for the slot of the latest close (``qh_sched`` raises it in the
cycle after ``close.valid``). A start is taken only while no solve is in the
unit. It latches the job and the kept exponent and zero flag.

From the cycle after the start, ``acc.req`` is high with row 0 and moves to the
next row in the cycle after each grant, up to row 32. ``solve_req.reading`` is
high from the cycle after the start until the cycle after the last row's
``rvalid``. Each returned row is converted and written to the store, and the
trace is summed alongside. ``matrix.valid`` is then high for one cycle with the
job, exponent, trace and zero flag, which hold their values until the next
start.

With the ACM granting every request at once, as ``qh_acm`` does, the timing
from a start in cycle s is:

============================================ ===========
event                                        cycle
============================================ ===========
``reading`` high, first ``acc.req``           s + 1
last grant (row 32)                          s + 33
last ``rvalid``                              s + 35
``reading`` low                              s + 36
last row written to the store                s + 37
``matrix.valid``                             s + 43
============================================ ===========

Number format
-------------

The exponent e is taken from the position p of the most significant set bit of
the close's magnitude OR: e = p - 16 when p is 17 or more, and e = 0 otherwise
(a zero OR included). This is the smallest e for which every part's magnitude is
below 2^(17+e). A part equal to -2^(17+e) would just fit with that e, but its
magnitude sets bit 17+e of the OR, so its matrix gets the next exponent. The
exponent is at most 15.

Each part x of each entry becomes the 18-bit mantissa m:

* for e = 0, m = x
* for e > 0, m = floor((x + 2^(e-1)) / 2^e), rounding half up
* where that gives 2^17, m = 2^17 - 1

Only a positive part within 2^(e-1) of 2^(17+e) saturates, and no negative part
can. The matrix entry is m * 2^e.

================ ================================================================
``matrix`` field value
================ ================================================================
``job``          the job given with the start
``exponent``     e
``trace``        exact sum of the real parts of the 32 diagonal entries, before
                 scaling, 40-bit two's complement
``zero``         the magnitude OR is zero, so every entry is zero
================ ================================================================

Pipeline
--------

The conversion works on ``acc.rdata`` in two stages. The first shifts each
32-bit part arithmetically right by e - 1 into a 19-bit value that keeps one
guard bit (for e = 0 the part is doubled). The second adds one in the guard
bit, drops it and applies the saturation, which needs only a compare with the
largest 19-bit value. The row is written in the following cycle.

The trace takes the lanes that hold a diagonal entry in each row, from the same
(i, j) table as the ACM, and sums their real parts as separate low and high
16-bit halves through a four-level adder tree and two accumulators. The halves
are joined after the last row, which keeps every adder at 24 bits or less.

Triangle store
--------------

Rows 0 to 31 are held in a ``qh_ram_1r1w`` of 32 x 576 bits at address r, and
row 32 in flops. Entry 16r + k of row r occupies bits 36k + 35 to 36k, real part
low. A read with ``rd_en`` and ``rd_row`` in cycle c returns ``rd_data`` in
cycle c + ``TriReadLatency`` (c + 2), registered, and the data holds until the
next read returns. The store is written only between a start and its
``matrix.valid``, and must not be read in that time. ``qh_sched`` ensures this by
starting a solve only when the solver is idle.

Reset
-----

While ``rst_n`` is low ``acc.req``, ``solve_req.reading`` and ``matrix.valid``
are low, and no close or start is taken. The triangle contents are not defined
after reset until the first ``matrix.valid``.

Checker
-------

``qh_bfp_checker`` is bound by ``qh_bfp_bind``. It asserts:

* a start only while the unit is idle, after a close and for that close's slot,
  followed by ``reading`` and ``acc.req``
* ``acc.req`` held with its slot and row until granted, and the slot of the
  latest close
* returned rows only while ``reading``, never stale, and every part within 18
  bits after the shift by e
* 33 grants and 33 returns when ``reading`` falls, and no close while reading
* a one-cycle ``matrix.valid`` after reading and conversion have finished
* triangle reads of rows 0 to 32 only, and none while a solve is in the unit
* the quiet ports in reset

Verification
------------

``qh_bfp`` is tested with ``qh_acm`` in ``dv/unit/acm/tb_qh_acm.sv``, described
with the covariance engine. For every solve the testbench finds the exponent by
its own search over the closed window's exact sums, rounds and saturates every
part, sums the trace, and compares these with ``matrix`` and with all 33 rows
read back through ``triangle`` at random gaps. A directed window with one
diagonal entry of 2^18 - 1 checks the saturation. The latency from start to
``matrix.valid`` that ``make build/unit/acm/passed`` prints is the 43 cycles
of the timing table above.
