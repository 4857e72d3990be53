Solver (qh_mvu, qh_mgs, qh_proj)
================================

The solver turns a closed window into projected weights. ``qh_mgs`` runs
orthogonal iteration on up to four columns against the covariance triangle
that ``qh_bfp`` has stored, decides the interference rank and keeps the
resulting Q per slot as the next warm start. ``qh_proj`` then forms
w' = w - Q(Q^H w) for the eight beams of the slot's channel, requantizes each
beam to 12+12 bits and hands the idle bank and a commit to the weight store.
Both sequencers do their vector arithmetic on ``qh_mvu``, which holds the two
pipelined complex MACs and the V and Z vector files.

One solve runs from ``matrix.valid`` to ``commit_done``. The two sequencers
never use the engine at the same time: ``qh_mgs`` starts a solve only while
``subspace.proj_busy`` is low, and ``qh_proj`` takes a subspace only from an
idle state.

Ports
-----

``qh_mvu``

============ ====================== ===========================================
port         modport                use
============ ====================== ===========================================
``clk``      input                  600 MHz clock
``rst_n``    input                  synchronous reset, active low
``triangle`` ``qh_tri_if.mvu``      triangle row reads during a matvec
``mgs_op``   ``qh_vec_if.engine``   commands of ``qh_mgs``
``proj_op``  ``qh_vec_if.engine``   commands of ``qh_proj``
============ ====================== ===========================================

``qh_mgs``

============ ========================== =======================================
port         modport                    use
============ ========================== =======================================
``matrix``   ``qh_matrix_if.mgs``       solve start with job, exponent, trace
``vec``      ``qh_vec_if.requester``    vector engine
``subspace`` ``qh_subspace_if.mgs``     hand-off to the projector
``slotmap``  ``qh_slotmap_if.monitor``  generations and remaps of the slots
``hostrd``   ``qh_hostrd_if.mem``       host reads of the warm-start store
``csr``      ``qh_solver_csr_if.mgs``   ``solve_done`` with slot, rank, iterations,
                                        kept mask, eigenvalues
============ ========================== =======================================

``qh_proj``

============ ========================== =======================================
port         modport                    use
============ ========================== =======================================
``subspace`` ``qh_subspace_if.proj``    job, rank and column mask, ``proj_busy``
``vec``      ``qh_vec_if.requester``    vector engine
``wproj``    ``qh_wproj_if.proj``       lock, quiescent rows, idle bank, commit
``csr``      ``qh_solver_csr_if.proj``  saturations per cycle
============ ========================== =======================================

While ``rst_n`` is low every valid, request and grant output of the three
units is low. In the first cycle after reset the engine grants a command,
``qh_mgs`` takes ``matrix.valid`` and a host read, and ``qh_proj`` takes
``subspace.valid``.

Solver parameters
-----------------

The job's ``cfg`` fields are sampled when the solve starts.

============= ======= =========================================================
field         width   meaning
============= ======= =========================================================
``columns``   3       d, the number of columns, 1 to 4 (0 acts as 1 and values
                      above 4 as 4)
``max_iter``  8       most iterations (0 acts as 1)
``tolerance`` 16      unsigned fraction in units of 2^-16. The loop ends when
                      every kept column has abs(lambda - lambda_prev) <
                      tolerance * 2^-16 * abs(lambda). Zero never ends it
                      early.
``collapse``  16      unsigned fraction in units of 2^-16. A column is dropped
                      when its residual norm squared is at or below
                      collapse * 2^-16 times its norm squared before projection.
``alpha``     16      unsigned 8.8. A kept column counts towards the rank when
                      lambda > 0 and lambda > alpha * sigma^2.
============= ======= =========================================================

Number formats
--------------

All scalar arithmetic truncates unless a rounding is named.

======================= ======================================================
quantity                format
======================= ======================================================
triangle entry T        18+18 mantissa, R = T * 2^exponent (``qh_bfp``)
V, Q                    18+18, value m * 2^-16, columns of unit norm
Z                       18+18 mantissa m with a column exponent E, value
                        m * 2^E in units of T. After a matvec the largest
                        part of each column lies in [2^15, 2^16), one bit of
                        headroom.
dot result              32+32, the sum of round(conj(x) * y / 2^8)
lambda, norms, sigma^2  float: sign, 10-bit exponent e, 18-bit mantissa m with
                        its top bit set, value m * 2^(e - 17), zero when m is
                        0
trace                   40-bit unsigned, converted to a float in units of T
warm-start Q            16+16, value m * 2^-14, rounded half up from 18+18 and
                        saturated
projection weights      12+12 with the bank shift of the beam
======================= ======================================================

Vector engine (qh_mvu)
----------------------

Commands
~~~~~~~~

A command is taken in the cycle ``req`` and ``gnt`` are both high. ``gnt`` is
combinational on ``req``, and the engine takes the mgs port first. The
requester holds ``req`` and ``cmd`` until the grant. Dot, xmq, read and matvec
answer with one ``rsp_valid`` pulse each, in command order, and the requester
takes the answer from ``rsp`` in that cycle. The values of a dot, xmq or read
are written into ``rsp`` as they complete and can change before the next
pulse. The exponents and zero flags of a matvec stay until the next matvec.
The other commands do not answer.

In the table p runs over the set bits of ``mask``. ``x_col``, ``y_col``,
``scalar`` and ``shift`` are indexed by p, and results go to ``value[p]``.

========== ==================================================================
op         operation
========== ==================================================================
matvec     Z[k] = R V[k] for k in ``mask``. Answer: ``exponent[k]`` (E of
           Z[k]) and ``zero[k]``.
dot        value[p] = sum over i of conj(x) y, x = V[x_col] (Z[x_col] when
           ``x_in_z[p]``, and then x_col must equal y_col), y = Z[y_col].
           With ``ext`` set, y is ``data[0..7]``, x is V[x_col] and i runs
           over the eight elements 8 ``chunk`` to 8 ``chunk`` + 7.
axpy       Z[y_col] -= round(scalar * V[x_col] / 2^shift), saturated to
           18 bits. The y columns of one command are distinct.
scale      V[x_col[0]] = round(Z[x_col[0]] * scalar[0].re / 2^shift[0]),
           saturated.
xmq        value[j] = 2^8 data[j] - sum over k in ``mask`` of
           round(scalar[k] * V[k][8 chunk + j] / 2^shift[0]), j = 0 to 7.
load       V[x_col[0]] (Z when ``to_z``) elements 4 chunk to 4 chunk + 3 =
           ``data[0..3]``.
read       value[0..3] = V[x_col[0]] elements 4 chunk to 4 chunk + 3.
========== ==================================================================

Every product of two 18-bit parts is rounded half up before it is summed, so
a product shifted right by s has 2^(s-1) added first. The lanes round this way
at every shift from 1 to 31. Matvec shifts its products by 6 and dot by 8.
The shift of axpy, scale and xmq must lie between 4 and 24. The lower bound
keeps every sum within 32 bits, and the upper bound is the largest shift that
the sequencers can issue.

======= ======== ============================================================
op      shift    origin
======= ======== ============================================================
axpy    10 to 24 24 - c, where c (0 to 14) cuts r_kj, a 32-bit dot result,
                 to an 18-bit mantissa
scale   4 to 20  4 - e, where e is the exponent of 1/sqrt(N) and N, the norm
                 squared of the column, lies between 1 and 2^31 - 1. A column
                 with N = 0 is dropped before the scale.
xmq     10 to 16 16 - h_b, where h_b (0 to 6) cuts the 24-bit coefficients of
                 the beam to 18-bit mantissas
======= ======== ============================================================

Pipeline
~~~~~~~~

Each lane takes one complex product a cycle. Lane 0 handles the even elements
and lane 1 the odd ones, and both run in lockstep on the same micro-op.

====== ===============================================================
cycle  stage
====== ===============================================================
0      micro-op issued, file operands read
1      operands registered, b recoded into nine radix-4 Booth digits
2      Booth rows of the four real products reduced to carry-save form
3      carry-save halves and rounding constant added, product shift
4      complex sum, accumulator of the tag selected
5      accumulate into one of four registers, or pass the product
6      lane sum (matvec, dot), difference (axpy, xmq) or pass (scale)
====== ===============================================================

A result is written or answered at the end of cycle 6. A dot of P pairs over
32 elements taken in cycle a answers in cycle a + 16P + 7, and a dot over an
eight-element chunk in cycle a + 4P + 7.

A command that reads or writes a column with a write still in the pipeline
waits before its first micro-op, so commands may be issued back to back
without hazards. A read waits until the pipeline is empty, then takes its
four elements as two pairs in two cycles.

Vector files
~~~~~~~~~~~~

V and Z are flops, 4 columns of 32 elements of 18+18 bits each, and Z keeps
the element shift of the matvec in progress beside every element. Each file
has one write port of four elements. Loads, axpy and scale results,
normalized matvec elements and renormalized pairs all use it, and a load
waits while a pair result is written to the same file. The lanes read one
element pair from each file per cycle through a one-hot select of column and
pair. Both read addresses are registered in ``qh_mvu_file``, and the
sequencer sends the address of the next cycle's micro-op a cycle ahead. The
select starts at that register and reads the file as it stands, so a read
sees a write of the previous cycle and the register adds no cycle. The
``HasVFile`` parameter of ``qh_mvu_file`` (1 by default) leaves the V file
out of the reduced-size layout only (synthesis document, section Reduced
sizes).

Matvec
~~~~~~

Matrix row i is formed as a dot product of row i of R with each column. The
16 entry pairs (i, 2m) and (i, 2m+1) go to lanes 0 and 1, and each pair is
used for the d columns in consecutive cycles, so a row takes 16 max(d, 2)
cycles. An entry with j >= i is read as stored, one with j < i is read at
(j, i) and conjugated in the multiplier. Every stored entry is therefore read
once for each matrix row it belongs to. The triangle is read one entry a
read, two reads a pair, through two address stages, the two-cycle triangle
latency and a lane-select register into a queue of five entries per lane.
Reads are issued only against free queue space.

The 32-bit sum of each element is normalized to an 18-bit mantissa with its
own shift of 0 to 14 as it completes, and the largest element of the column
is tracked. When all rows are written the column is renormalized to one
exponent, two elements a cycle, right shifts rounded half up. The answer
follows the renormalization.

=========== ====================================
d           matvec, command to answer (cycles)
=========== ====================================
4           2,133
3           1,605
2           1,077
1           1,060
=========== ====================================

Orthogonal iteration (qh_mgs)
-----------------------------

``matrix.valid`` latches the job, exponent, trace and zero flag. The solve
starts once no solve is running and ``subspace.proj_busy`` is low. A zero
matrix gives rank 0 and zero iterations at once and clears the slot's warm
start.

Otherwise the parameters are converted to floats, and each column k < d with
its warm-start bit set is loaded from the Q store into V[k]. Every other
column starts as dropped, and so does a column whose bit a remap clears while
it loads. Each iteration then runs these steps.

1. Replacement. Each dropped column k, in ascending order, is loaded with its
   basis vector (elements of (+-2^14, +-2^14) with fixed pseudo-random signs),
   projected off every column that is not dropped, one at a time, and
   normalized into V[k]. If its residual norm squared is at or below
   collapse * 2^-16 of the basis norm squared, V[k] is cleared and the column
   stays dropped.
2. Matvec Z = R V over the d columns.
3. Rayleigh quotients lambda_k = Re(v_k^H z_k) * 2^(E_k - 8) and the norms
   squared before projection, from two dot commands.
4. Right-looking modified Gram-Schmidt in column order. For column k the
   residual norm squared is compared with collapse * 2^-16 times its norm
   before projection, and a column at or below it (a zero column included)
   is dropped. A kept column is scaled by 1/sqrt of its norm into V[k], then
   r_kj = q_k^H z_j is formed for every later column j in one dot command,
   each r_kj is cut to an 18-bit mantissa with a shift, and one axpy command
   removes q_k from all later columns.
5. Convergence. The iteration converges when at least one column is kept and
   every kept column was kept in the previous iteration too and moved by less
   than the tolerance.

The loop ends on convergence or after ``max_iter`` iterations. Then
sigma^2 = (trace - sum of lambda over kept columns) / (32 - d), with the
trace in units of T and 1/(32 - d) a constant, and a negative difference
gives sigma^2 = 0. The rank mask holds the kept columns with lambda > 0 and
lambda > alpha * sigma^2.

The reciprocal square root starts from ``qh_rsqrt_seed``, a 64-entry table of
10-bit values indexed by the exponent parity and five mantissa bits (written
by ``scripts/gen_rsqrt_seed.py``), and takes two Newton steps
y' = y (3/2 - (f/2) y^2) on the scalar unit, about 50 cycles.

The operands of every scalar operation are registered for one cycle before
the unit's first stage, to keep the state decode out of the multiplier's
cycle. The sequencer waits for the unit to go idle before it uses a result.

Results
~~~~~~~

When the solve ends, the warm start is stored (below), then ``solve_done`` and
``subspace.valid`` are high together for one cycle. ``subspace.kept`` is the
rank mask and ``subspace.rank`` its population count, at most d. The Q columns
stay in the V file for the projector.

With ``solve_done`` the ``csr`` port also carries the kept mask (the columns not
dropped in the last iteration), lambda_k of every kept column and sigma^2, each
converted to binary32 in covariance units as the DMA unit document describes.
A column that was not kept reads zero, and a zero matrix gives a kept mask,
eigenvalues and sigma^2 of zero.

Warm start
~~~~~~~~~~

The Q store is a ``qh_ram_1rw`` of 1024 words of 128 bits. Word
{slot, column, element / 4} holds four elements, element e in bits 32e + 31 to
32e, real part low. One valid bit per slot and column is kept in flops.

* A solve that ends with the slot's generation in ``slotmap`` equal to the
  job's writes every kept column (the columns not dropped in the last
  iteration, including those below the rank threshold) and then sets the
  slot's valid bits to exactly the kept mask. A solve that keeps no column
  therefore clears them.
* Each word of the store is written only while the slot's generation still
  equals the job's. A solve whose slot is remapped before the store starts
  writes no word and leaves the valid bits alone, and a remap during the store
  blocks the write in the remap's own cycle and every later one. The store's reads still
  run, and the solve takes the same number of cycles. The words written before
  the remap stay in the RAM and read back through the host window, but the
  remap has cleared the valid bits, so no later solve starts from them.
* Once ``qh_mgs`` has started, a remap of the slot fails the compare for the
  rest of the solve, so only the generation compare at the start could be
  fooled by 256 remaps. Between the close and that start lie the ``qh_bfp``
  pass and the conversion, about 50 cycles, and 256 remaps need at least 256
  ``TABLE_COMMIT`` writes, each behind a ``TABLE_WRITE`` that changes the
  shadow, which the host port cannot carry in that time.
* ``slotmap.remap`` clears the slot's valid bits in the next cycle, and wins
  over a write in the same cycle.
* Reset clears every valid bit. A zero matrix clears the slot's bits.

A host read (``hostrd.req``, word address slot*128 + column*32 + element) is
taken in the cycle after the request, or in the first later cycle the solver
leaves the RAM free. ``rvalid`` follows two cycles after that with the element
as 16+16. The solver holds the RAM for single cycles of the warm-start load
and store only, so a host read waits at most a few cycles.

Projector (qh_proj)
-------------------

On ``subspace.valid`` the projector raises ``lock_req`` for the job's channel
and holds it until ``lock_gnt``, which returns the channel's shift word and
loaded bit. If the channel is not loaded or the rank is 0, it pulses
``unlock`` and in the next cycle requests a commit with ``commit_quiescent``
set, touching no row. The beam count is the ``Beams`` parameter of
``qh_proj`` (8 by default), which only the reduced-size layout lowers
(synthesis document, section Reduced sizes).

Otherwise it makes three passes over the four quiescent rows, each row read
with ``q_req`` held until ``q_gnt`` and its data taken at ``q_rvalid``. Each
row gives one command per beam on the row's eight inputs, so the eight beams
interleave through the engine. Each command is registered before it reaches
the engine and held there until the grant, so the first command of a row is
requested two cycles after the row's ``q_rvalid``.

1. Coefficients. Dot commands accumulate c_b = Q^H w_b over the four rows,
   in units of 2^-8 of a weight step. Each beam's coefficients are then cut
   to 18-bit mantissas with one rounded shift h_b for the beam.
2. Peaks. Xmq commands form w'_b = w_b - Q c_b with eight fraction bits, and
   the largest part of each beam is kept.
3. Write. The same xmq commands are repeated, each result is requantized and
   the row is written to the idle bank (``p_req`` held until ``p_gnt``).
   ``unlock`` is pulsed in the cycle after the last ``q_rvalid``.

After the fourth row the bank shift word is written (``bshift_wr``, one
cycle) and ``commit_req`` is pulsed with the slot, the job's generation and
``commit_quiescent`` low. ``proj_busy`` stays high until ``commit_done``.
Whether the commit is applied is decided in the weight store, which also
discards it after any remap of the slot since the close (weight store unit
document, section Spectrum boundary).

Requantization
~~~~~~~~~~~~~~

Let m be the number of magnitude bits, beside the sign, of the largest part
of w'_b * 2^8 over the beam's 32 weights (m = 0 when w'_b is zero), and s the
beam's quiescent shift.

* p = 19 - m, or 0 when m = 0. With this power the largest part needs exactly
  12 bits.
* s' = s + p clamped to 0 to 15, and the weights are scaled by p' = s' - s.
* Each part is round(w' * 2^p'), half up, saturated to -2048 to 2047.
* s' is the beam's field of the bank shift word.

A negative p means the projected beam outgrew 12 bits, and the shift drops by
-p to compensate. If s < -p the shift stops at 0 and the weights saturate.
A positive p raises the shift. Past 15 it stops there and the beam keeps
fewer than 12 bits. Every weight with a saturated part adds one to
``sat_count`` (0 to 8 a cycle), including the rare case where rounding carries
a part of 2047.5 or more to 2048.

Cycle counts
------------

Measured in the unit test at d = 4 (``make build/unit/solver/passed``).

========================================================== ======================
span                                                       cycles
========================================================== ======================
one iteration (matvec 2,133, Rayleigh and MGS 791)         2,924
``matrix.valid`` to ``commit_req``, rank 4, 8 iterations   26,045
projector at rank 1, 2, 3, 4                               574, 946, 1,317, 1,693
zero matrix, ``matrix.valid`` to ``commit_req``            28
========================================================== ======================

With the ACM pass (1,170), ``qh_bfp`` (50) and the wait for a spectrum
boundary (1,536) from the budget, a window close reaches the first spectrum on
new weights after 28,801 cycles at rank 4 with eight iterations, against the
target of 40,000. The projector reads every row three times, because a beam's
power of two needs its largest projected weight before any row can be
written, and there is no storage for w'.

Checkers
--------

``qh_mvu_checker``, ``qh_mgs_checker`` and ``qh_proj_checker`` are bound into
the three units. They assert quiet outputs during reset, the request and grant
rules of every port, command legality and one answer per answering command,
triangle rows in range and only during a matvec, a bounded matvec, one writer
per vector file, a registered file read address equal to the address of the
micro-op that uses it, one host read at a time, a remap clearing the warm
start, no warm-start write once the slot's generation has changed, the lock covering
every quiescent read and released before the commit, a single commit per solve
and a rank equal to the population count of the mask.

Unit test
---------

``dv/unit/solver/tb_qh_solver.sv`` runs the three units with a model of the
triangle RAM and of the weight store's projector port, random grant delays
included. ``tb_qh_solver.cpp`` draws each window covariance in double precision
from 4,096 snapshots of a 4 x 8 half-wavelength array (steering vectors plus
unit noise), scales it to the accumulator range, quantizes it as ``qh_bfp``
does and builds the reference projector from the dominant eigenvectors of that
triangle with a Jacobi eigensolver. The cases cover one to four interferers at
10 to 40 dB INR, random directions, two nearly co-directional interferers, a
source on one input, noise only, an all-zero matrix, d = 1 and 3, full-scale
and small quiescent weights, clamped shifts (among them beams on one input at
shift 15 whose projection leaves a residue of one or two bits), a warm start,
an unloaded channel, a remap during a solve, in the warm-start load, in the
warm-start store, in the cycle of the store's first write and in the cycle of
its first write after column 0, a reset during a solve, and host reads of the
warm-start store. Every column must enter the first matvec of a solve loaded
whole into V or written by a scale. Each projected commit must give interferer
power at least 40 dB below quiescent over the eight beams, look-direction gain
within 0.5 dB of the reference, ||Q^H w'|| < 2^-10 ||w|| and the reference
rank. Cases with a clamped shift check the requantization rule only. After each
remap case the slot's valid bits must be clear, and its words read back through
the host window must equal those read before the case. The exception is column
0 in the case that remaps after it, which must read back as a unit vector in
the reference subspace.

The test is built from ``dv/unit/solver/files.f`` and run by
``make build/unit/solver/passed``.
