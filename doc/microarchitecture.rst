Microarchitecture
=================

The engine is seven units around one complex MAC array. The job manager
fetches work and writes results, the DMA owns the AXI4 port, the
dictionary store holds two dictionary slots in 128 SECDED banks, and the
sequencer drives the array, the orthogonalizer and the LS unit one
micro-op per cycle. ``rtl/omp_top.sv`` wires the units, and
``rtl/omp_pkg.sv`` holds the types that cross unit boundaries.

OMP splits into three tasks per iteration (atom search, least squares and
the estimate update), and atom search carries most of the work. We run all
three on the one array and keep the dictionary explicitly stored, so any
basis works, as in "A Single-Precision Compressive Sensing Signal
Reconstruction Engine on FPGAs", Sections 3 and 4.1. The QR update by
modified Gram-Schmidt, the reciprocal square root from a table seed and
Newton steps, and the final back substitution follow the highly parallel
OMP of the thesis "VLSI Architectures for Compressive Sensing and Sparse
Signal Recovery", Section 6.3.1.

This note fixes what passes between units. What is seen at the block's
ports is in ``interface.rst`` and the arithmetic is in ``numerics.rst``.

Conventions
-----------

- One clock. Every unit output is driven from a flop unless a row below
  says otherwise.
- A valid/ready pair transfers when both are high in the same cycle. Valid
  never waits for ready, and the payload holds while valid is high and
  ready is low.
- A fixed latency L means that an input presented in cycle t gives its
  output in cycle t + L.
- ``rhu`` and ``sat`` are the rounding and saturation of ``numerics.rst``.
- ``omp_ram_sp`` writes when ``en_i`` and ``we_i`` are high, reads when
  ``en_i`` alone is high, gives the read data one cycle later and holds it
  until the next read. ``omp_ram_2p`` has one write and one read port with
  one cycle of read latency and no read of the word written in the same
  cycle.
- Unit latencies are package constants in ``omp_pkg``. A unit that needs
  a different latency changes the constant, and the sequencer follows it.

DMA clients
-----------

The DMA serves four clients: descriptor reads and pilot reads for the job
manager, dictionary-load reads for the dictionary store, and one write
client for the job manager.

- A request is an ``omp_dma_req_t`` (16-byte aligned address, count of
  16-byte beats). A client has one request in flight at a time and issues
  the next one only after the previous one's done pulse.
- The DMA cuts a request into bursts under the burst and outstanding-read
  limits of ``interface.rst``. Because load bursts may hold only two of the
  read places, a job read always finds a free one.
- Read beats come back to the client in address order with ``beat_last``
  on the request's final beat. The descriptor and pilot clients take a beat
  in every cycle (they have no ready). The load client has a ready, and
  the DMA holds its beats in a two-burst load buffer whose space is
  reserved when the AR is issued, so RREADY stays high.
- Every beat of a failed burst is still delivered. The done pulse comes
  after the last beat and carries the first SLVERR or DECERR response
  seen, or OKAY.
- A write request is followed by its data beats on a valid/ready channel
  with strobes and ``last``. Its done pulse comes once every B response of
  the request has arrived and carries the first non-OKAY response.
- Read data is routed to its client by RID, with the IDs of
  ``interface.rst``. Bursts of one ID return in order.

Job handshake
-------------

- The job manager offers admitted jobs in ring order on ``job_valid`` /
  ``job_ready``. The sequencer raises ``job_ready`` as a level when the
  array is free for a new job. While it is high, the watchdog of the
  oldest job not yet accepted runs, whether or not that job is ready to be
  offered. This handshake is the one exception to the valid/ready rule of
  the conventions. The job manager raises ``job_valid`` only while
  ``job_ready`` is high, because a prefetched job that is aborted must be
  able to leave without reaching the sequencer. Once raised, ``job_valid``
  holds until the transfer.
- ``pilot_ready`` is high while the pilot buffer holds the complete
  pilots of the oldest accepted job that has not yet consumed them. The
  sequencer moves them into the residual and pulses ``pilot_free`` when
  the buffer may be refilled. The job manager starts the next job's pilot
  read only after that pulse.
- Each admitted job carries ``rset``, the result-state set it owns. The
  job manager gives the two sets alternately and admits a job only when a
  set is free. A set is free again once the job manager has written that
  job's result buffer.
- ``done_valid`` / ``done_ready`` carries one ``omp_done_t`` per accepted
  job, in acceptance order, after the LS unit has filled the job's result
  set. A job stopped before any atom still passes through a back
  substitution with support zero, so the final energy reaches its set.
- A done with a status other than OK names its fault in ``err_src``
  (``ErrSrcDictEcc``, ``ErrSrcQStoreEcc`` or ``ErrSrcPilotEcc``). The job
  manager logs it as the job's deciding fault. For a killed job it keeps
  only an ECC_UNCORRECTABLE done, because the sequencer reported that
  before it saw the kill.
- ``ls_wait`` is high, with ``ls_wait_ring_idx``, while an accepted job is
  stalled only because the LS unit or the R store still serves an earlier
  job's back substitution. The job manager pauses that job's watchdog for
  as long as it is high.
- ``kill_valid`` is a one-cycle pulse with a ring index and stops that job
  only. One kill is outstanding at a time. It ends with ``kill_ack`` once
  the named job's datapath work has stopped, but for a pivot result still
  owed to it (see Kills under the sequencer), or with that job's done,
  whichever comes first. A kill that names a job in back substitution
  stops the LS unit's solve, which still pulses ``bs_done_valid`` for the
  job once its pipelines are empty.

Job manager
-----------

The job manager is built from parts that meet in ``omp_job_mgr``:

======================  ======================================================
module                  role
======================  ======================================================
``omp_regs``            APB4 register file, load control, interrupt
``omp_errlog``          error log with its waiting side entries, counters
``omp_ring_fetch``      the two job places, job offer, watchdog, kills
``omp_job_fetch``       descriptor reads and checks, pilot reads, ownership of
                        the pilot buffer (the RAM is in ``omp_orth``)
``omp_job_handoff``     done capture and the table of retired jobs
``omp_completer``       result-buffer and completion-entry writes
======================  ======================================================

- A consumed descriptor takes one of two places, which it keeps from the
  descriptor read until its done is taken or it is retired. The places
  follow each other in ring order, so at most one job runs and one is
  prefetched.
- A job that dies before the array is retired into an eight-entry table
  indexed by the low ring-index bits. The completer takes the entry at
  CQ_TAIL from that table, or else the next done, so completions leave in
  ring order.
- Each job carries its deciding fault and at most one later fault found
  before the completer takes it (a failed read after an abort, or a kill
  after an ECC_UNCORRECTABLE done). The completer pushes them in that
  order and then the faults of its writes, one entry a cycle.
- The R store, load-buffer, scrubber and load-end entries wait one deep
  per source in ``omp_errlog`` and enter the log in cycles without a job
  entry.

Sequencer
---------

The sequencer is split into modules that each own one part of the
iteration:

====================  ==================================================
module                contents
====================  ==================================================
``omp_seq``           unit boundary, ECC of the array job, stop verdict,
                      LS wait
``omp_seq_fsm``       iteration state machine and its counters
``omp_seq_shape``     fold and group counts and step timings, fixed when
                      the job is accepted
``omp_seq_ops``       micro-op program, the slot each state injects
``omp_seq_pipe``      slot pipe, dictionary reads, orthogonalizer commands
                      and the lane op register
``omp_seq_support``   search reports, running best atom, atom mask and
                      the selection invariants
``omp_seq_ls``        LS ops built from tree sums, back substitution op
``omp_seq_done``      finished jobs, done order, kills and acknowledges
====================  ==================================================

A stop verdict or a kill of the array job squashes the slot pipe. The slot
at the operand stage in that cycle still drives its operands, but its lane
op is dropped, and so is any write-back of that op's product or
accumulator (``OrthWbXiMul``, ``OrthWbXiAcc``, ``OrthWbRmMul``,
``OrthWbScale``). The register files and the Q store therefore never take
a product that the array did not compute. The assertion
``a_result_wb_with_op`` in ``omp_seq_pipe`` checks the pairing, and
``a_prod_with_write_back`` and ``a_acc_with_write_back`` in ``omp_orth``
check it at the write-back.

The mask holds every atom that reached a pivot test in the job, accepted
or rejected, so a selected atom is never one already in the support or
one already rejected. The orthogonalizer keeps the energy of the last
atom kept, and that energy never rises within a job. Both rules are
checked by assertions.

The computed energy itself can rise. When the residual is nearly
orthogonal to every atom, the projection removes less than the rounding
of the residual update adds, and the verdict drops the atom with stop
reason STALLED. ``corner_stops`` in ``make test`` reaches this with pilots
orthogonal to both columns of a 16 x 2 dictionary. Such pilots raise the
energy in about one job of four, so the test submits jobs until one does.

Kills
~~~~~

A kill of the array job in cycle t squashes the slot pipe, drops the LS
ops of the job that ``omp_seq_ls`` has not yet sent, and holds the job in
the drain state. The job completes once ``DrainCycles`` (32) have passed
and no pivot result is owed to it, and only then can the sequencer take
the next job.

The flush leaves the output register of ``omp_seq_ls`` alone, because an
op there must hold until the LS unit takes it. A pivot op sent there
before the kill is therefore taken later, and while an earlier job's back
substitution holds ``op_ready`` low it waits for the rest of that solve.
The pivot result does not name its job, so ``omp_seq_ls`` sets
``pivot_owed`` when it sends a pivot op and clears it with
``pivot_valid``, and the drain does not end while it is set. We keep the
next job off the array instead of dropping the stale result by count, as
the search reports are dropped. The result goes straight from the LS unit
to the orthogonalizer's scale registers, where a count in the sequencer
cannot stop it, and ``a_pivot_expected`` requires that no pivot result
reach a live job that does not wait for one. A job that is not killed
never waits on the flag, so its cycles do not change.

The kill is acknowledged once the 32 cycles are over, also while a pivot
result is still owed. The job manager sends one kill at a time, so a kill
of the solving job would otherwise wait for the end of the very solve it
should stop. The next kill can only name that job, because it and the
killed job hold both prefetch places, and the LS unit then stops the
solve, so the pivot comes back soon after. On build 1, with an abort of
the solving job 12 cycles after the abort of the killed job, the drain
took 72 cycles and the next job read came 43 cycles after the second
abort write.

These results of the array, the stores and the LS unit can arrive after
the kill. Each is tied to its job or arrives within the drain's 32 cycles,
except the pivot result, which the drain waits for. In the kill sweeps on
build 1 no tree sum, verdict or search report came later than the bounds
below.

==========================  ===================  ==========================================
result                      latest arrival       what keeps it from the next job
==========================  ===================  ==========================================
tree sum                    t + 6                taken only while the job is live and not
                                                 draining, and the kill cycle's sum is
                                                 flushed
energy verdict              t + 10               ignored in the drain, and the next job
                                                 opens its verdict only after its own E0
stall limit in              t + 16               the next job's first stall test follows
``omp_orth_stop``                                its own E0 and first iteration
search report               t + 10               dropped by count (``omp_seq_support``)
dictionary ECC flag         t + 5                ring index, and ignored in the drain
Q store and pilot buffer    t + 3                ignored in the drain, and ring index on the
ECC flags                                        way to the job manager
pivot result                1,300 cycles after   ``pivot_owed``, the drain waits
                            an earlier job's
                            solve op was taken
                            (4,560 at K_MAX 64)
``bs_done``                 any time             ring index of the record, and a job killed
                                                 on the array asks for no solve
R store ECC flag            during the solve     ring index of the solving job, to the job
                                                 manager only
``bs_busy``                 level                read only for kills of jobs in back
                                                 substitution and for the LS wait
==========================  ===================  ==========================================

A stale ``LsStoreR`` or ``LsStoreZ`` op left in the output register
returns nothing. It writes R, z and the support list of the killed job
ahead of every op of a later job, which writes its own entries before it
reads them.

The drain is longest when the killed job sends its first pivot op just
after an earlier job's solve op was taken, and that job is not killed as
well. After a 32-column solve op the LS unit takes its next op 1,264
cycles later (7 + 2k cycles for each column k from 31 down to 7, 21
cycles for each of columns 6 to 1, and 13 cycles for the conversion, the
last column and the FMA pipes). The pivot then takes 35 cycles from
intake to ``pivot_valid``, so the drain ends at most 1,300 cycles after
the solve op was taken. Neither figure depends on LANES, so the bound
holds for builds 0 and 1. A 64-column solve (build 4) takes 4,525 cycles,
so there the drain can last about 4,560 cycles. On build 1 a job of
M = 1 and N = 1 sends its pivot op 48 cycles after the solve op at the
earliest, which leaves a drain of up to 1,252 cycles after the kill.

No job read is due during that wait. The solving job keeps its prefetch
place until its done, which follows ``bs_done``, and the killed job holds
the other place. The next descriptor read comes 7 cycles after
``bs_done``, while the drain still waits for the pivot, so the drain does
not move it. In a 1,247-cycle drain on build 1 that read came 1,220
cycles after the abort write.

==================================  ================  ==================================
assertion                           module            fails when
==================================  ================  ==================================
``a_pivot_result_owed``             ``omp_seq_ls``    a pivot result comes with none owed
``a_one_pivot_owed``                ``omp_seq_ls``    a pivot op is sent while a result
                                                      is owed
``a_pivot_owed_to_waiting_job``     ``omp_seq_fsm``   a result is owed to a job that is
                                                      neither in the pivot wait nor
                                                      draining
``a_drain_ends_without_pivot``      ``omp_seq_fsm``   the drain ends while a result is
                                                      owed
``a_drain_acked_once``              ``omp_seq_fsm``   the drained job leaves before its
                                                      kill is acknowledged
==================================  ================  ==================================

Dictionary reads
----------------

A read request presented with ``rd_valid_i`` in cycle t returns
``rd_data_o`` in cycle t + ``DictReadLatency``. Datapath reads have the
highest priority and are never refused. Lane l receives:

- ``DictRdRow``: entry (``row``, ``atom`` + l), with ``atom`` a multiple
  of LANES inside the full atom groups.
- ``DictRdCol``: entry (``fold`` * LANES + l, ``atom``) for any atom,
  full group or packed group. Lanes whose row is at or above the job's M
  are masked, so their banks are not enabled, they raise no ECC flag and
  they read zero.

``ecc_valid_o`` is high with the data when any enabled bank corrected a
single-bit error or found a double-bit error, and carries the ring index
of the request.

Every bank has its own enable, write enable and write-data selects. We
decode them from the stage-1 access tag and register them in
``omp_dict_addr`` beside the bank address, so no cycle is added. With a
single op register feeding all 128 macros, ``make synth`` of the default
build missed setup by about 2 ns, and a copy per bank leaves each
register with one macro to drive. Each copy is gated by its bank
enable to keep synthesis from merging the copies back into one flop.

The scrub bank, the scrub read mask and the fill mask are sampled one
cycle before the access reaches the banks. Their sources hold them until
then, with one exception. When the scrubbed slot stops being valid while
a scrub read is in flight, the scrubber clears its floor and reported
banks, and the read reaches the banks with the full mask, so the store
takes the full mask in that case. The assertion
``a_bank_ctrl_matches_shared`` checks every copy against the shared
decode of the bank stage.

Lane micro-op
-------------

The sequencer presents one ``omp_lane_op_t`` per cycle with operands
``a`` and ``b`` for each lane. The orthogonalizer drives the operands
from flops, already aligned with the op. Lanes that take no part in an
operation are given zero operands. In each lane the product is
``p = (conj_a ? conj(a) : a) * b``, exact, 37 bits a component.

==================  ==================================================
kind                effect
==================  ==================================================
``LaneMul``         ``prod_o`` carries p in cycle t + ``LaneMulLatency``.
``LaneMac``         acc = (first ? 0 : acc) + p. ``acc_o`` shows the new
                    value from cycle t + ``LaneAccLatency``. p also appears
                    on ``prod_o``. A MAC with ``last`` ends a search pass:
                    the lane then holds c = sat(rhu(acc, shift), 18) per
                    component, with this op's ``shift``.
``LaneDot``         S = sum of p over all lanes. A fold accumulator takes S
                    on ``first`` and adds S otherwise. On ``last`` the fold
                    sum leaves on ``sum_o`` with the op's ``tag`` in cycle
                    t + ``TreeLatency``.
``LaneSquare``      Squares the c of the latest MAC with ``last`` issued
                    in cycle t - ``LaneAccLatency`` - 1 or earlier:
                    mag = c.re^2 + c.im^2. Lanes with ``lane_mask`` set are
                    candidates with atom index ``atom`` + l. The op's
                    operands and ``shift`` are not used.
``LaneDotSearch``   A DOT whose fold sum on ``last`` is rounded and squared
                    as above, as one candidate with index ``atom`` unless
                    ``atom_masked``.
==================  ==================================================

Within one search the candidates arrive in increasing atom order. The
winner of a SQUARE is the largest magnitude with the lowest index on a
tie. A candidate replaces the running best only when it is strictly
larger. ``new_search`` clears the running best before the op is applied,
and ``end_search`` reports it in cycle t + ``SearchLatency``:
``best_found`` is low when no candidate was seen.

Correlation square
------------------

Each lane squares its rounded correlation on its four MAC multipliers,
so the array has no squarer per lane. A SQUARE loads c into both operand
registers of the lane and multiplies with ``conj_a`` set. The real part
of conj(c) * c is c.re^2 + c.im^2, and the imaginary part is zero. The
product register then feeds the argmax tree, ``LaneMulLatency`` cycles
after the SQUARE. With 18-bit components the largest magnitude is 2^35,
at c = (-2^17, -2^17), which the 37-bit product and the 36-bit magnitude
hold exactly.

The lane copies the accumulator of a pass, shifted, into a hold register
one cycle after the pass's last MAC has written it, so the next pass's
first MAC can clear the accumulator at once. Rounding and saturation
happen on the way into the operand registers. A SQUARE issued in cycle t
therefore sees the hold of a MAC with ``last`` from cycle t - 4
(``LaneAccLatency`` + 1) or earlier, and a later pass's hold replaces it.

The sequencer issues each SQUARE exactly four slots after the last MAC of
its pass. The next pass's first rows take the slots in between, and the
SQUARE takes the one slot of each pass without a dictionary row, so a
pass of M rows still costs M + 1 cycles. A pass of fewer than four rows
can end before the SQUARE of the pass ahead of it, and that SQUARE still
sees its own pass, because a hold is seen only four cycles after its MAC.
After the last full group of a search three slots stay empty ahead of its
SQUARE, and the packed group, if any, starts after it. The single squarer
at the adder tree output still serves DOT_SEARCH.

Orthogonalizer lanes
--------------------

The residual rm and the working column xi are held in flops, one
``omp_orth_slice`` per lane. A slice holds its lane's FOLDS =
ceil(M_MAX / LANES) entries of each, so lane l, fold f holds row
f * LANES + l. The slice also holds the subtract-round write-back of the
lane product or accumulator, the pilot load, the dictionary column load,
the lane's scaled Q word and the lane's A and B operand selects. Its only
parameter is ``Cfg``, which all instances share, so the slice is
synthesized once and all lanes link the same netlist. The lane index
comes in on ``lane_i``, and the lane takes word l mod 4 of each pilot row,
because each fold starts on a pilot row boundary.

``omp_orth_lanes`` keeps what all lanes share:

=======================  ===================================================
part                     contents
=======================  ===================================================
operand stage            operand selects, fold and write-back kind, taken
                         from the slot pipe one stage early and registered
                         here (``opnd_q``), with the slot pipe's squash
write-back pipeline      kind, fold and column of a write-back, delayed to
                         the lane product (``prod_wb``) and accumulator
                         (``acc_wb``). Its first stages feed the group
                         copies, and its last ones the Q write control
                         and the assertions.
renormalization sweep    busy flag and fold counter, for the assertions
broadcast row            row select register, group select, rounding to rb
Q write control          ``q_wr``, column and fold of the scaled Q column
group copies             per group of ``OrthGroupLanes`` (8) slices, every
                         control the slices share (table below), the row
                         select and the registered broadcast row
=======================  ===================================================

A slice uses the operand selects, the delayed write-backs, the sweep's
fold, the shift k and the pilot row in the cycle they arrive, as selects
and shift amounts deep in its datapath. Each group of slices, which is
one row of the orthogonalizer's floorplan, therefore takes them from
flops of its own. ``omp_orth_lanes`` keeps the group copies of the
controls, ``omp_orth`` those of the coefficients and the scale, and
``omp_orth_stop`` drives ``renorm`` and k from one flop pair per group
(parameter ``Copies``). The flops carry ``keep`` so that synthesis does
not merge them back into one. No slice reads a shared register, and
``a_group_copies_agree`` (controls) and ``a_coef_copies_agree``
(coefficients, compared in the cycles they are used because they carry no
reset) check each group's copies against the shared values. Synthesis
merges the shared stages, which carry no ``keep``, into one group's
copies, so in the netlist that group's flops also drive the Q write
control.

The sequencer issues the operand selects, fold, write-back kind and
coefficient column one stage early (slot stage 4), and the orthogonalizer
registers them per group, so no cycle is added. The slot pipe's squash
comes with the command and drops there what it drops in the pipe: the
slot entering the operand stage and the result write-back of the op in
the operand stage. The pilot row (valid, row, first and data) and M are
registered per group one cycle after the pilot buffer presents them,
because the buffer's data register is its own. The energy DOT after the
last pilot row reads the residual's next state, so it still meets that
row and the job start takes no extra cycle. The reorthogonalization
coefficient is selected from ``c2_q`` by the early column and registered
per group. A coefficient of that column written in the same cycle is
passed on at once, because the last reorthogonalization DOT's coefficient
can arrive in the cycle before its first MAC's operands.
``a_c2_selected`` checks the register against the column in the operand
cycle.

The table lists every signal that reaches the slices at the default build
(128 slices in 16 groups). Pins are slice input pins, bits times slices
reached. Each signal used to come from one flop, or straight from the slot
pipe, and each now comes from one flop per group, which drives 8 slices
(4 for a pilot word).

===============================  ====  ======  =====  ===================
signal                           bits  slices  pins   copied per group
===============================  ====  ======  =====  ===================
row fold select                  3     128     384    yes
broadcast row                    36    128     4,608  yes
operand select A (``a_sel``)     3     128     384    yes
operand select B (``b_sel``)     3     128     384    yes
operand fold (``fold``)          3     128     384    yes
write-back kind (``wb``)         3     128     384    yes
product write-back kind, fold    6     128     768    yes, already
accumulator write-back kind,     6     128     768    yes, already
fold
renormalization flag, fold       4     128     512    yes, already
renormalization shift k          6     128     768    yes, already
coefficient (``coef``)           36    128     4,608  yes
coefficient ``c2``               36    128     4,608  yes
scale mantissa                   18    128     2,304  yes
Q scale shift                    5     128     640    yes
M                                9     128     1,152  yes
pilot valid                      1     128     128    yes
pilot row                        6     128     768    yes
pilot first                      1     128     128    yes
pilot data, each of 4 words      32    32      1,024  yes
===============================  ====  ======  =====  ===================

Each pilot word goes to every fourth slice, 32 at the default build, and
a group's copy holds all four words. ``lane_i`` is a constant per slice,
the dictionary and Q words, the product and the accumulator are per lane,
and clock and reset are left to clock tree synthesis and reset buffering.
We copied every signal, because in the block run of ``make synth``, which
buffers no net, none of them could be shown clear of the clock by 300 ps.
The source of each copy now drives 16 group flops and the shared register
(17 loads a bit) instead of 128 slices. These copies have not yet been
timed in ``make synth``.

Each slice has one subtractor per write-back source and one shifter pair,
and the write-back fold only steers which entry takes the result. The
coefficients and the scale stay in ``omp_orth``.

Renormalization
~~~~~~~~~~~~~~~

``omp_orth_stop`` asserts ``renorm`` for one cycle after every energy,
with the shift k, and drives one copy of both to each group of slices.
The slices shift one fold a cycle through their shifter pair. Fold f is
shifted in cycle t + f, where t is the cycle of ``renorm``. The sweep
covers all FOLDS of the build (one on build 5, two on the default build
and eight on build 1), whatever the job's M. Folds past the job's M hold
zero after the pilot load, and a shifted zero stays zero.

The search reads the residual in fold order, at most one fold a cycle,
and its first read comes after cycle t. A row read or an ``OrthBRbFold``
operand therefore finds its fold already shifted. The row read takes
place three cycles ahead of the op (below), one cycle earlier than before
the row select was pipelined, so the first search after a renormalization
starts one cycle later than it did: the wait after the last E0 DOT is 10
cycles, and the update program starts the search F + 10 cycles after its
first energy DOT, where F is the job's fold count. The first row read then
comes exactly one cycle after ``renorm``, and ``a_row_renormalized``
fails with one cycle less. The next residual write-back comes in the update program, long
after the sweep has ended. These assertions in ``omp_orth_lanes`` check
the reads and writes during a sweep:

===============================  =============================================
assertion                        fails when
===============================  =============================================
``a_row_renormalized``           a broadcast row read takes a fold at or past
                                 the one being shifted
``a_operand_renormalized``       an ``OrthBRbFold`` operand reads a fold at or
                                 past the one being shifted, or an
                                 ``OrthARm`` or ``OrthBRm`` operand reads a
                                 fold past it
``a_write_back_renormalized``    an ``OrthWbRmMul`` write-back lands on a fold
                                 at or past the one being shifted
``a_renorm_after_sweep``         ``renorm`` comes while a sweep still runs
``a_pilot_after_sweep``          a pilot write comes while a sweep still runs
===============================  =============================================

The ``OrthARm`` and ``OrthBRm`` operands take the slice's next-state value,
so they may read the fold being shifted in that cycle.

A sweep never meets the next job's pilot load. After a job's last energy
come its verdict, its finish and the next job's pilot reads through the
slot pipe, which together take longer than the eight cycles of the longest
sweep. A kill leaves a sweep running, since it shifts only the aborted
job's residual, which nothing reads again, and the drain after a kill is
longer still.

Broadcast row
~~~~~~~~~~~~~

A search row (``OrthBRbRow``) sends residual element m, rounded to rb, to
the B operand of every lane. The select runs over three registered stages
and is issued four cycles ahead of the op, slot stage 2 of the
sequencer's slot pipe:

=====  ==========  ==============================================  =======================
stage  slot stage  logic                                           registered
=====  ==========  ==============================================  =======================
1      2           row index from the slot pipe                    per group: hit flag,
                                                                   fold, lane in group
2      3           each slice's fold select (``row_o``), the       per group: the element,
                   group's 8:1 lane select, zero unless the group  zero unless hit
                   holds the row
3      4           OR over the groups, rounding to rb              per group: the row
4      5           each slice's B operand select                   lane operand
=====  ==========  ==============================================  =======================

No flop drives more than one group's fold selects or B operand selects.
The row is read from the residual in stage 2, three cycles ahead of the
op. ``a_row_broadcast`` compares every group's row register with a shadow
taken from the residual in the read cycle, two cycles later, and
``a_row_renormalized`` checks the read against the sweep in stage 2. A
squash does not stop a row already in these stages. Its B operand select
is dropped, so nothing reads it.

We chose a group of 8 slices from the stage budget of 2.5 ns at the slow
corner. Stage 2 holds the slice's fold select (599 ps in the 32-lane
layout, where a slice has eight folds) and an 8:1 select of 36 bits,
three mux levels, about 1 ns in all, inside one row of the floorplan.
Stage 3 holds a 16-input OR at the default build (four levels) and the
rounding, a 16-bit increment with saturation, less than one 32-bit add,
and leaves over half the cycle for the wire across the die to 16 row
registers. A group of 16 would double the load of every select and row
register and still need an 8:1 OR, and a group of 4 would give 32 row
registers of 36 bits and a 32:1 OR across the die. The same size serves
the other group copies, so each floorplan row has one set. No synthesis
or layout was run with this pipeline.

LS unit operations
------------------

``omp_ls_op_t`` moves on ``op_valid`` / ``op_ready``. ``op_ready`` is low
while the unit cannot take the op, for instance while a back substitution
still reads the R and z store.

==============  ======================================================
kind            effect
==============  ======================================================
``LsPivot``     s = binary32(value.re * 2^exponent). The pivot result for
                column ``col`` leaves on ``pivot_valid_o``: accept when
                s is not below the pivot threshold, and then the reciprocal
                square root, its lane mantissa and shift. On accept the
                unit keeps 1/R(col, col).
``LsStoreR``    R(row, col) = binary32(value * 2^exponent), per component.
``LsStoreZ``    z(col) = binary32(value * 2^exponent), and ``atom`` is
                entry ``col`` of the job's support list.
``LsBacksub``   Solves R x = z for ``support`` columns into result set
                ``rset`` together with the support list and ``energy``,
                then pulses ``bs_done_valid_o``.
==============  ======================================================

The job manager reads a result set through ``rd_set`` and ``rd_index``.
Atom and coefficient (real part in bits 31:0) follow one cycle later, and
``rd_energy`` shows the set's final energy.

Dictionary loads
----------------

``load_start`` is a one-cycle pulse with ``load_desc`` stable. The
dictionary store checks the shape first, and a refused load leaves every
slot as it was. The register file applies the same shape rule at the
START write, and only a start that passes it counts as a load start for a
descriptor check in the same cycle. The job manager keeps ``slot_in_use``
high for a slot while any job that passed its check on that slot has not
completed, and the load's first bank write waits until it is low.
``load_done`` pulses with the final ``load_status``. The job manager
raises ``load_start`` only while no load runs.

A dictionary of M rows and N atoms fills the first E = ceil(M * N / LANES)
words of every bank in its slot. The full atom groups take G * M rows and
the packed group takes the rest. The load writes every word below E
except, when M * N is not a multiple of LANES, the banks of row E - 1
past the last entry (bank M * N mod LANES and up). Those banks get zero
codewords in one bank cycle before the first column write. Words at or
above E keep whatever they held, and nothing reads them:

- Row reads cover full groups only, and column reads mask rows at or
  above M, so a job reads loaded entries only.
- The scrubber walks rows 0 to E - 1 of each VALID slot. It restarts at
  row 0 of a slot that is not VALID, because a reload can make E smaller.

The loader keeps E for each slot beside the slot state. Beside running
jobs the tail fill costs one free bank cycle, so the load proceeds at the
rate of its column writes (one per free cycle, which atom search gives
once a pass). In simulation a shadow of the words written since reset
checks every bank read.

Loads share the AXI port with job reads under the limits given above for
DMA clients. The load buffer takes a beat a cycle, and a load beat with a
double-bit error in the buffer ends the load with READ_ERROR.

ECC reporting
-------------

Every RAM over 4,096 bits stores 32-bit words with Hsiao SECDED check bits
and corrects single-bit errors in its read path. The findings reach the job
manager, which counts them, logs double-bit errors and decides job status:

- The dictionary store flags datapath reads with the request's ring index
  (``ecc_valid_o``), and its scrubber reports each write-back and each
  double-bit word with slot, bank and address (``scrub_event_valid_o``).
  A scrub step reads one row and writes back its lowest corrected bank.
  The row is read again for its next corrected bank, with a read mask
  (``read_mask_o``) that enables only the banks above the last write-back
  and leaves out the double-bit words already reported in the row, and
  the row is left after its last write-back. A read that returns
  double-bit words raises one report, naming the lowest of them, so each
  double-bit word is read and counted once per pass.
- The LS unit flags R-store reads of a back substitution with the solving
  job's ring index. The solve reads each off-diagonal entry twice, once
  for each of its two FMA steps, and every read that finds an error in
  either word raises one flag, so a faulty word is reported twice. A
  double-bit error there makes that job's completion ECC_UNCORRECTABLE
  unless an earlier fault decided its status.
- The DMA flags its load buffer. A double-bit error in a load beat ends
  the load with READ_ERROR.
- The Q store and the pilot buffer flag each row read that has a finding.
  The sequencer passes these flags on (``qstore_ecc_valid_o``,
  ``pilot_ecc_valid_o``) with the ring index of the job that read the row.
- A double-bit error read by the array's job ends it ECC_UNCORRECTABLE at
  the end of its current phase, also when a stop test fires in the same
  iteration. A dictionary error read by a speculative search counts only
  if the job goes on. The completion's ``err_src`` names the first error
  that counted (DICT_ECC, QSTORE_ECC or PILOT_ECC). A job killed after such
  an error also reports ECC_UNCORRECTABLE.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``. Each
harness puts one unit of the default build in an environment of free
inputs, constrained only by the interface rules of this note, and the
target fails unless every proof ends in PASS. A bounded proof (BMC) covers
every input sequence from reset up to its depth. We chose each depth from
cover statements in the harness, which name the step where the cases that
matter are first reached. The steps given below come from those cover
statements run in SymbiYosys cover mode outside ``make formal``, which
runs the proofs only, so they are not rechecked when the RTL changes. No
make target runs them. To repeat them, run a harness's ``.sby`` file with
``mode cover`` and the ``smtbmc yices`` engine. Yosys reads the RTL with
SYNTHESIS defined, so the immediate assertions that a proof checks inside
a module sit under ``FORMAL`` outside the simulation block, and RAM
wrappers elaborate to their macros.

===========  ==========================  ===========  ====================================
proof        module                      engine       what it proves
===========  ==========================  ===========  ====================================
secded       ``omp_secded_enc``,         SMT, 1 step  every data word with no flip decodes
             ``omp_secded_dec``                       clean, every single flip of the 39-bit
                                                      codeword is corrected and every double
                                                      flip is flagged and not corrected
completer    ``omp_completer``           k-induction  entries in CQ_TAIL order with the
                                         (unbounded)  taken job's tag, ring index, phase and
                                                      next sequence number, one entry per
                                                      job, result writes of support + 1
                                                      beats before the entry, no wait on a
                                                      write request or the entry's beat,
                                                      and progress
dma_wr       ``omp_dma_wr`` with         k-induction  for requests of up to 8 beats, a
             ``omp_dma_split``           (unbounded)  request is taken whenever the
                                                      previous one is done, its first
                                                      beat comes in the next cycle, and
                                                      its done comes after its last beat
ring_fetch   ``omp_ring_fetch`` with     BMC, 28      jobs reach the completer in ring order
             ``omp_job_fetch`` and                    with their own tags, the job at
             ``omp_job_handoff``                      CQ_TAIL is always held somewhere and
                                                      never twice, no descriptor read
                                                      past SQ_TAIL, slot ownership, pilot
                                                      buffer release, and progress
dma_rd       ``omp_dma_rd`` with         BMC, 14      read limits, routing and beat counts
             ``omp_dma_split``
===========  ==========================  ===========  ====================================

The SECDED harness has no state, so one step covers every input.

The rules that can be stated inside a module also run in simulation as
assertions at the end of that module: ``a_tail_not_behind_read``
(``omp_job_fetch``), ``a_done_after_pilots_freed`` and
``a_job_held_once`` (``omp_ring_fetch``), ``a_tail_job_held``
(``omp_job_mgr``), ``a_entry_names_tail``, ``a_sequence_follows_tail``,
``a_take_starts_write``, ``a_request_taken`` and ``a_entry_beat_taken``
(``omp_completer``), ``a_idle_takes_request``, ``a_first_beat_taken`` and
``a_data_before_done`` (``omp_dma_wr``), ``a_write_slot_free``
(``omp_dict_loader``), ``a_reads_limit``, ``a_load_reads_limit``,
``a_job_read_finds_slot`` and ``a_beat_in_request`` (``omp_dma_rd``), and
``a_flags_exclusive`` and ``a_corrected_one_bit`` (``omp_secded_dec``).
Rules that need the harness's view of the environment, such as tags and
beats per ID, are checked in simulation by the testbench scoreboard.

The completer harness offers the job at CQ_TAIL from the retire table or
as a done record, never both, and answers writes with free ready and done
timing within the write side's contract, which the ``dma_wr`` proof
establishes. A result write must carry exactly support + 1 beats with
``last`` on the final one, and an entry write one beat. Because the write
side is idle whenever the completer takes a job or its result write is
done, the result request, the entry request and the entry's beat are
taken in the cycle they are offered. The harness proves this, so the
completer has no wait in those three states. For progress, a job ready
at the tail is taken in the cycle the completer is idle, its first write
request follows in the next cycle, and CQ_TAIL moves in the cycle of the
entry write's done. The entry write request of a killed or failed job
thus follows one cycle after the job is taken, and the rest is the
response time of the write itself. The proof closes by k-induction at
depth 12 with invariants that tie the harness to the completer's state
and its beat FIFO.

The write-side harness gives ``omp_dma_wr`` a client that holds a
request until it is taken and then sends exactly its beats with ``last``
on the final one, and an AXI subordinate with free AW, W and B timing
whose B comes only after the last W beat of its burst. Requests start on
any 16-byte address and are at most 8 beats long, so a request that
crosses a 4 KiB page is split in two. The invariants count the beats not
yet on W (in the skid buffer or still with the client) against the beats
of the bursts not yet sent, and the proof closes by induction at depth 2.
In a run outside ``make formal`` with requests of up to 33 beats, the
longest result write of the default build, the induction had not
finished after six minutes, so requests of more than 8 beats and the
64-beat burst split rest on the assertions ``a_idle_takes_request`` and
``a_first_beat_taken`` of the write side and ``a_request_taken`` and
``a_entry_beat_taken`` of the completer, in simulation.

The ring-fetch harness models the DMA clients (four descriptor beats, then
the done), a sequencer that accepts at most two jobs, gives each done in
acceptance order only after the job's pilots were freed or the job was
killed, and answers a kill at most once, and a completer that takes the
job at CQ_TAIL as ``omp_completer`` does and holds it for a free time.
Descriptors carry their ring index as the tag, and a free choice breaks
one field, M, N, the dictionary ID or the threshold. Slots change state as
the loader changes them, and a slot counts as written from the first cycle
of a load in which no job holds it. The harness proves:

- Ordering: the completer takes jobs only at CQ_TAIL, in ring order, each
  with its own tag (zero after a failed descriptor read), and never one
  that was not consumed.
- Nothing lost or duplicated: once consumed, the job at CQ_TAIL is in a
  place, the retire table, the done record or the completer, and no job is
  in a place and the done record at once.
- Ring windows: SQ_HEAD and a descriptor read in flight never pass
  SQ_TAIL, and the completion entries that they reserve never pass
  CQ_HEAD + 256. The harness writes SQ_TAIL and CQ_HEAD in either
  direction as the registers allow, checked against the engine's
  pointers of the setup cycle, and a new value lands in the cycle after
  the write's access cycle.
- Slot ownership: a job offered to or running on the array never uses a
  slot that a load has begun to write. The slot itself shows LOADING from
  the accepted start on, as ``interface.rst`` requires, while the job
  finishes on the old contents.
- Pilot buffer: a done never finds the pilot buffer still held by its own
  job without another reason to release it in that cycle
  (``done_holds_buffer`` in ``omp_ring_fetch``). A run of this proof
  outside ``make formal``, with the harness's rule that a done follows its
  job's ``pilot_free`` or a kill removed, failed at step 15, which shows
  that the check is not vacuous.
- Progress: a killed or failed place retires in the cycle its last read
  response arrives and is in the retire table in the next, and a job ready
  at CQ_TAIL is taken in the cycle the completer is free. With the
  completer proof this bounds a killed or failed job at the tail to two
  cycles from its last AXI response to its entry write request.

An OK job is first taken by the completer at step 18, a killed running job
at step 18, a second retired job at step 16, a job is offered while its
slot is LOADING at step 15, two jobs are held by the sequencer at once at
step 25, and the completion ring is full with a read in flight at step
9, so depth 28 covers these with room for backpressure. The proof takes
about 15 s at that depth.

The DMA harness answers AR with free ready and R with beats of a free
client ID that has a burst outstanding, oldest burst of that ID first,
with ``last`` on its final beat, so IDs interleave freely. Clients keep a
request stable until it is taken. A descriptor read is four beats on a
64-byte boundary, a pilot read at most M_MAX / 4 beats and a load request
at most two full bursts. R data carries its ID in its low bits. The proof
shows:

- At most 8 bursts are outstanding on the bus, at most 2 of them loads,
  at most one descriptor burst and two pilot bursts, and a descriptor or
  pilot burst waiting for AR always finds a free read place.
- Every beat a client receives lies inside its request, the last one is
  marked, the done comes only after all of them, and a client never gets
  more beats than R brought for its ID, so no beat is lost, duplicated or
  given to another client. Descriptor and pilot beats carry their own ID.

Load credit is used up at step 6, two load bursts are outstanding beside a
descriptor and a pilot burst at step 9, and a load request of more than
one beat is done at step 13, so depth 14 reaches these. A load buffer
that fills with 128 beats needs over 128 steps and is left to simulation,
as are requests longer than two bursts. The load buffer RAM elaborates
to its register-file macro, which the proof treats as a black box with
free read data, so load beat data is not covered.

