Design review
=============

The architecture was reviewed before design work, independently of its
writing and from the requirements and the architecture alone. Each row is
a failing case the review showed, with the fix taken into the architecture
and the test or run that covers it. The tests named here are those of
``make test`` on the default build unless another build or target is
named. A run that fails on the design as it stands is listed in
``dv/known_failures.txt`` and in the known issues of the README. Where a
covering run is narrower than the case, the row says what it leaves out.
Every test that a row names now runs in ``make test``, on the build
that the Makefile gives it. ``make fuzz-seeds``, ``make support``,
``make crossing`` and ``make load-beside-jobs`` run outside it and were
last made as the README's measured results state, not on every change
since. A row that says a test runs outside ``make test`` was written
before the test joined it.

First review
------------

====  ==============================================  ========  ==========================================  ==========================================
row   failing case                                    severity  fix                                         covering test or run
====  ==============================================  ========  ==========================================  ==========================================
1     A padded layout of the last atom group rejects  serious   The last partial group is packed column by  ``capacity`` (M=255 N=514 and M=200 N=650,
      legal dictionaries. M=200, N=650 needs 1,200              column and searched through the adder       and the descriptor check at every M from 1
      words per bank against 1,024, and M=255, N=514            tree, so every M*N up to 131,072 fits in    to M_MAX), ``capacity`` on build 1
      needs 1,275.                                              ceil(M*N/LANES) words per bank.             (LANES=32, M=255 N=514 and M=187 N=700)
2     Words never written by a load are read          serious   Per-bank read mask from the sequencer. A    ``random_init`` (random bank contents, M
      (padding lanes, rows at or above M, the                   load fills the words of its last row that   below LANES, N not a multiple of LANES, a
      scrubber's walk), and random RAM contents                 it does not write, and the scrubber walks   full scrub of both slots, no ECC event),
      decode as double-bit errors.                              only the loaded extent.                     ``scrub_extent``, ``fill_beside_jobs``,
                                                                                                            and the bank monitor of every test (a read
                                                                                                            of an unwritten word fails)
3     A kill without a job identity stops the wrong   serious   Kill, acknowledgement, job done and ECC     ``abort_prefetched``, ``abort_backsub``
      job while two jobs share the datapath.                    flags carry the ring index.                 (abort and watchdog expiry of the first
                                                                                                            job around its back substitution while the
                                                                                                            second searches)
4     A watchdog started at admission charges a       serious   The count starts when the array is free     ``watchdog_b2b_target`` (64 back-to-back
      prefetched job for the job ahead of it.                   for the job.                                jobs of the target shape M=128, N=512,
                                                                                                            K=16, limit 12.5 % above one job's own
                                                                                                            run), ``watchdog_b2b`` (the same at M=64,
                                                                                                            N=256, K=8), ``watchdog_expiry`` (a pilot
                                                                                                            read held back 20,000 cycles)
5     A dead prefetched job holds its place until     serious   Dead jobs retire into an in-order pending   ``pilot_error_prefetched``,
      the running job ends, breaking the 2,000-cycle            completion queue at once.                   ``abort_prefetched`` (both measure the
      bound.                                                                                                next read against the bound), and
                                                                                                            ``consumed_limit`` in ``make job-rules``
                                                                                                            (seven dead jobs behind a held result
                                                                                                            write, build 1)
6     Load bursts of 256 beats, 8 outstanding, delay  serious   At most two load bursts of at most 64       ``abort_during_load`` (load into the
      a job's descriptor read by about 3,000 cycles.            beats outstanding, and job reads always     standby slot, read latency 100 to 300
                                                                find a free read slot.                      cycles, ready withheld on a quarter of
                                                                                                            cycles, next descriptor and pilot read
                                                                                                            measured against the bound)
7     The next job overwrites a result still being    serious   Result state is double-buffered per job.    ``result_backpressure`` (K=32 then K=1 on
      written out.                                                                                          the other slot with write ready withheld)
8     A load start lands between a descriptor read    minor     Slot check ordered against load start in    ``load_check_race`` (load starts from 24
      and its check.                                            one cycle.                                  cycles before to 24 after the descriptor
                                                                                                            data)
9     A failed completion write leaves last lap's     minor     Phase bit, error log with tag and status,   ``completion_write_error`` (failed entry
      entry in place.                                           and a sequence number (second review, row   writes in the second lap)
                                                                3).
10    A one-word pilot buffer takes 128 cycles to     minor     128-bit buffer, four pilots a cycle.        ``cycle_target``
      empty.
11    The cycle table left out about 200 cycles.      minor     Rows added, margin about 10 %.              ``cycle_target``
12    A 16x18 multiplier cannot square the            minor     18x18 multipliers, and the accumulator is   ``shapes`` (M=256 with full-scale pilots,
      accumulator or form the norms.                            rounded to 18 bits with one shift per       bit-exact against the model),
                                                                search, as ``numerics.rst`` states.         ``dv/unit/corr_array`` (every shift, with
                                                                                                            rounding and saturation)
13    R counts the first pass's rounding twice.       minor     R holds the sum of the coefficients         every top-level test (coefficients and Q
                                                                actually subtracted.                        bit-exact against the model, Q
                                                                                                            orthonormality bound)
14    The energy test skipped E0.                     minor     The energy test runs on E0.                 ``zero_pilots``, ``corner_stops``
====  ==============================================  ========  ==========================================  ==========================================

Second review
-------------

====  ==============================================  ========  ==========================================  ==========================================
row   failing case                                    severity  fix                                         covering test or run
====  ==============================================  ========  ==========================================  ==========================================
1     A load of M=256, N=1,024 passes the per-field   serious   The load's shape is checked before any      ``load_bad_shape`` (both slots compared
      limits but needs twice a slot, and its writes             state change. A refused load reports        word for word), ``load_refused``
      land in the other slot.                                   BAD_SHAPE and changes no slot.
2     Pilot beats of an aborted prefetched job        serious   The prefetch place and the pilot buffer     ``abort_prefetched_pilots``
      arrive after the next job's pilot read started            are freed only after the retired job's
      and are taken as its pilots.                              last read response.
3     One phase bit cannot tell a stale entry two     serious   Every completion carries a 32-bit sequence  ``completion_write_error``
      laps old from a new one after a failed write.             number, and the host clears the ring
                                                                before enabling the engine.
4     A healthy job expires its watchdog while it     serious   The watchdog pauses while the job waits     ``watchdog_slow_predecessor``
      waits for a slow write of the job ahead of it.            only for an earlier job, for the LS unit,
                                                                a result set or its turn to write.
====  ==============================================  ========  ==========================================  ==========================================

Review of the built design
--------------------------

The job path as built was read unit by unit, and the top-level tests added
since then found more faults (rows 6 to 11).

====  ==============================================  ========  ==========================================  ==========================================
row   failing case                                    severity  fix                                         covering test or run
====  ==============================================  ========  ==========================================  ==========================================
1     Reset is low at time zero, so flops that start  minor     Every reset of the testbench has an         ``smoke`` and ``random`` on every build,
      random see no asserting edge and the reset                asserting edge after time zero, and the     ``random-seed2``, and ``make fuzz-seeds``
      checks fire with some simulator seeds.                    checks start from it.
2     A load beside running jobs waits for a          minor     Only the packed group's last row is         ``fill_beside_jobs``, ``make
      whole-slot zero fill before its first column              filled, and the scrubber walks the loaded   load-beside-jobs``
      write.                                                    extent.
3     Corrections in the Q store and the pilot        minor     The sequencer reports both RAMs' findings   ``ecc_qstore``, ``ecc_pilot``,
      buffer are not counted, for want of a port.               with the ring index.                        ``ecc_last``
4     An error-log entry of a failed write carries    minor     Every entry carries a source code.          every test that expects a fault checks the
      only the job's status, so it cannot be told                                                           source of its entry (``axi_error_matrix``,
      from the job's own fault.                                                                             ``completion_write_error``, the abort,
                                                                                                            watchdog and ``ecc_*`` tests among them)
5     The APB manager never issues back-to-back       minor     The bus model issues back-to-back           ``registers_b2b``, ``reset_b2b``,
      transfers.                                                transfers and random gaps.                  ``doorbell_b2b``
6     A job whose pilot read hangs is never caught    serious   The count starts in the first cycle the     ``watchdog_expiry``
      by its watchdog, because the count started                array is free for the job.
      with the pilots.
7     LOAD_STATUS read in the transfer right after a  minor     The status reads BUSY, or BAD_SHAPE for a   ``registers_b2b`` (BUSY in the transfer
      START shows the previous load's status.                   refused shape, from the cycle after the     right after START),
                                                                write.                                      ``load_status_after_start`` (LOAD_STATUS,
                                                                                                            STATUS and both slots in the two transfers
                                                                                                            after accepted and refused STARTs)
8     A job checked in the cycle of a START that is   minor     Only a start that the dictionary store      ``refused_load_race`` (refused shape and
      then refused with BAD_SHAPE completes                     takes counts in the descriptor check. The   refused START while a load runs, landed on
      DICT_NOT_READY, although no slot changed.                 register file applies the store's shape     the check's cycle and 3 cycles either
                                                                rule at the START write.                    side)
9     A burst with several errored beats could count  minor     The specification counts errored transfers  ``burst_pilot_errors``,
      and log once per beat, and the specification              and logs one entry per transfer, and a      ``burst_load_errors``,
      did not say.                                              load reads to its end before READ_ERROR.    ``burst_write_errors``
10    The scrubber read a double-bit word twice in    minor     A re-read of a row enables only the banks   ``scrub_rows`` (a double-bit word below
      one step and counted it once in CNT_ECC_FATAL.            above the last write-back and leaves out    and above corrected banks, a lone
                                                                the double-bit words already reported, so   double-bit word, counters and log exact),
                                                                each is read and counted once per pass.     ``scrub_multi_fatal`` (two to four
                                                                                                            double-bit words in one row, adjacent and
                                                                                                            distant banks, beside corrected words),
                                                                                                            ``fuzz`` (random fault test, CNT_ECC_FATAL
                                                                                                            exact with the scrubber on)
11    A kill squashed the lane op at the operand      serious   A squash drops the write-back of a lane     ``abort_sweep`` (40 aborts over a job's
      stage but not its orthogonalizer write-back,              result together with its op.                run, fails on the design without the fix),
      so a product the array never computed was                                                             ``fuzz-seed4`` on build 1, which first
      written into the working column, the residual                                                         showed it
      or the Q store.
====  ==============================================  ========  ==========================================  ==========================================

Review of the orthogonalizer slices
-----------------------------------

The residual and working column moved into one slice per lane, and the
residual is now renormalized one fold a cycle. These cases were worked
through with the change itself. The change has not had a review
independent of its writing.

====  ==============================================  ========  ==========================================  ==========================================
row   failing case                                    severity  fix                                         covering test or run
====  ==============================================  ========  ==========================================  ==========================================
1     A broadcast row read or an ``OrthBRbFold``      serious   The sweep shifts fold 0 in the cycle in     ``smoke`` and ``random`` on all six
      operand takes a fold that the renormalization,            which the whole residual was shifted        builds, ``cycle_target`` (the cycle figure
      now one fold a cycle, has not reached yet, and            before, and the other folds in the order    did not change). A copy with the sweep
      the search correlates with an unshifted                   and at the rate the search reads them, so   started one cycle late fails ``smoke`` on
      residual.                                                 the sequencer needs no added cycles.        build 1.
                                                                ``a_row_renormalized`` and
                                                                ``a_operand_renormalized`` check every
                                                                read.
2     A residual write-back (``OrthWbRmMul``) lands   minor     None needed. The next write-back comes in   ``random`` on all six builds, ``support``,
      on a fold not yet renormalized and is shifted             the update program, after the search and    ``tied_atoms``
      afterwards.                                               the MGS of the next atom.
                                                                ``a_write_back_renormalized`` checks it.
3     The next job's pilot load meets a sweep, and    serious   None needed. The verdict, the finish and    ``smoke`` and ``random`` on all six
      the new pilots are shifted.                               the next job's pilot reads take longer      builds, ``capacity``
                                                                than the longest sweep (eight cycles).
                                                                ``a_pilot_after_sweep`` checks it.
4     A kill or abort lands in the middle of a        minor     The sweep runs to its end. It shifts only   ``abort_sweep``, ``abort_running``
      sweep.                                                    the aborted job's residual, and the drain
                                                                after a kill outlasts it.
5     M is smaller than one fold, and the sweep       minor     The sweep covers every fold of the build.   ``shapes`` (M of 1, 7 and LANES - 1)
      walks folds the job never uses.                           The pilot load clears the folds past M,
                                                                and a shifted zero stays zero.
6     A build has one fold (build 5, M_MAX 64 at 128  minor     With one fold the sweep is the single       ``smoke`` and ``random`` on builds 5 and
      lanes) or eight (build 1, 32 lanes).                      cycle of ``renorm`` and its busy flag       1, ``capacity`` and ``fuzz-seed4`` on
                                                                never sets. With eight the sweep lasts      build 1
                                                                eight cycles and stays ahead of the search
                                                                as in row 1.
====  ==============================================  ========  ==========================================  ==========================================

Lane correlation square
-----------------------

Each lane now squares its rounded correlation on its own MAC multipliers,
and the lane squarers are gone. This review of the change was made apart
from its writing. It worked from the requirements, the architecture,
``numerics.rst`` and ``microarchitecture.rst``, and then through
``omp_lane``, ``omp_corr_array``, the sequencer's issue of SQUARE and the
reference model. No case below fails on the lane square. Rows 8 and 9 name
gaps in the earlier coverage. Row 13 is a disagreement outside the lane
square that the corner cases ran into, and row 14 a fault in the
sequencer's kill that the kill sweep found, fixed with this review.

Two checks were added for these cases:

- The correlation array's unit testbench compares every lane's own
  candidate (valid and magnitude) for every SQUARE, not only the winner,
  and ``test_square_edges`` puts accumulators on both sides of the rounding
  edges at both saturation limits. Both run in ``make test`` with the unit
  test. Its runs on builds 0 and 1 took the same time before and after them
  to within 0.4 s (6.2 to 6.7 s a run on build 0).
- The probe ``lane_square`` runs on build 1 outside ``make test``. Its
  square watch follows every lane pass at the array's op input, rounds the
  pass's accumulators itself, and checks that each SQUARE comes exactly
  four cycles after its own pass, names that pass's group and squares in
  every lane what that pass left. It passed on seeds 1 to 3 of build 1, in 44 to 113 s each on a shared
  machine, and on seed 1 of the default build without coverage
  (``COV_FLAGS= TB_DIR=build/tb_plain``), in 27 s.

====  ==============================================  ========  ==========================================  ==========================================
row   failing case                                    severity  fix                                         covering test or run
====  ==============================================  ========  ==========================================  ==========================================
1     A pass's correlation rounds to a saturation     serious   None needed. The 37-bit product and the     ``dv/unit/corr_array``:
      corner, (-2^17, -2^17) above all, and the                 36-bit magnitude hold 2^35 exactly, the     ``test_saturation`` (exact and saturated
      square or its compare loses a bit.                        lane rounds before it saturates as          corners in every lane at shifts 0 to 3)
                                                                ``numerics.rst`` does, and the square's     and ``test_square_edges`` (accumulators on
                                                                imaginary part is zero. ``omp_lane``        both sides of each rounding edge at both
                                                                asserts the widths and the zero imaginary   limits, in both parts, at six shifts from
                                                                part.                                       0 to 15). ``lane_square`` (every corner
                                                                                                            squared in lanes of build 1). With
                                                                                                            unit-norm columns the search shift keeps
                                                                                                            each part of cs within about 2^16, so no
                                                                                                            legal dictionary saturates it, and the
                                                                                                            top-level corners use columns of norm 8
                                                                                                            whose picks are all rejected (row 13).
2     The largest squares differ only in low bits     serious   None needed. The magnitude stays 36 bits    ``lane_square`` (the three values and 2^34
      (2^35 at (min, min), 2^35 - 2^18 + 1 at a                 unsigned through the lane, the argmax tree  in one search, eight searches a job, each
      mixed corner and 2^35 - 2^19 + 2 at (max,                 and the running compare.                    search's atom compared with the order
      max)), and a narrow or signed compare orders                                                          worked out in the testbench from the
      them wrongly.                                                                                         numerics), ``test_square_edges`` (every
                                                                                                            lane's own magnitude compared, not only
                                                                                                            the winner).
3     A pass of one, two or three rows ends before    serious   None needed. A SQUARE comes exactly four    ``test_short_passes`` (1 to 3 rows, up to
      the SQUARE of the pass ahead of it, and that              slots after its own pass's last MAC, when   N_MAX / LANES passes, tight schedule,
      SQUARE reads the later pass's hold.                       that pass's hold has just become visible,   builds 0 to 2, every lane checked).
                                                                and a later pass's hold becomes visible     ``lane_square`` (M of 1 to 5 with N of
                                                                one slot after that at the earliest.        N_MAX and N_MAX - 16, 600 to 700 SQUAREs a
                                                                                                            run issued after a later pass had ended,
                                                                                                            each lane compared with its own pass's
                                                                                                            accumulator). In ``make test`` the default
                                                                                                            build runs short passes only in the unit
                                                                                                            test and in the one-pass search of
                                                                                                            ``shapes`` (M of 1). ``lane_square`` was
                                                                                                            run once on the default build.
4     One-pass searches follow each other, and the    minor     None needed. The sequencer starts no        ``test_back_to_back_searches`` (the next
      next search's rows overwrite the hold before              search before the previous result is used,  search's rows run before the SQUARE).
      the last SQUARE.                                          so this meeting happens only at the         ``lane_square`` (N = LANES with M of 1 to
                                                                array's interface, which allows it.         3, eight jobs behind one doorbell).
5     The last full group's SQUARE is lost or         serious   None needed. Three slots stay empty ahead   ``lane_square`` (no pass owed at
      overtaken, because the search ends on it or               of that SQUARE and the packed group starts  ``end_search`` and no ``DOT_SEARCH`` while
      the packed group follows it.                              after it, so candidates keep increasing     a SQUARE is owed, with N a multiple of
                                                                atom order, which ``omp_corr_array``        LANES and not), ``shapes`` and ``random``
                                                                asserts. Packed atoms in the empty slots    on every build.
                                                                would break that order for a one-fold
                                                                atom.
6     The architecture's 516 cycles a search at       minor     None. The margin takes the 48 cycles a      ``cycle_target`` (11,445 cycles a job
      M=128, N=512 assume the SQUARE uses the pass's            job.                                        against 12,500, as the README gives).
      spare slot, but the last one waits three empty
      slots, 519 cycles.
7     A lane without an atom is squared as a          serious   None needed. A SQUARE covers only full      ``a_square_in_full_group`` in
      candidate.                                                groups, atoms past them go through          ``omp_seq_pipe`` on every top-level test,
                                                                ``DOT_SEARCH`` with their own mask bit,     ``shapes`` and ``lane_square`` with N not
                                                                and row reads cover full groups only, so    a multiple of LANES, ``test_all_masked``.
                                                                every lane of a SQUARE has an atom.
8     A selected or rejected atom in a lane group is  serious   None needed. The SQUARE takes its group's   ``a_selected_unmasked`` and
      squared as a candidate again, because the                 slice of the mask at the operand stage,     ``a_selected_untried`` on every test.
      SQUARE takes the mask of another group or from            and the mask changes only at a pivot        ``lane_square`` (near-copies over 100
      before the pivot result.                                  result, before the next search's first      atoms at 32 lanes, 52 or 53 rejected
                                                                SQUARE.                                     lane-group atoms a run, and the corner
                                                                                                            jobs, which reject eight atoms in a row
                                                                                                            and check each search's atom). Before this
                                                                                                            probe, ``pivot_limit`` and
                                                                                                            ``duplicate_column`` rejected atoms only
                                                                                                            in the packed group, since their
                                                                                                            dictionaries have at most 40 atoms.
9     Equal squares in one SQUARE, in two SQUAREs or  serious   None needed. The argmax tree keeps the      ``test_ties`` and ``test_saturation``.
      against a packed atom give a higher index.                lower lane, the running compare replaces    ``tied_atoms`` and ``full_scale_search``
                                                                only on a strictly larger square, and       tie a lane atom with a packed one.
                                                                candidates arrive in increasing atom        ``lane_square`` ties four copies at 2^35
                                                                order.                                      (lanes 5 and 21 of group 0, which meet at
                                                                                                            the tree root, group 1 and the packed
                                                                                                            group) and takes them in index order. On
                                                                                                            the default build no top-level test of
                                                                                                            ``make test`` ties two lane-group atoms,
                                                                                                            since the other pairs of ``tied_atoms``
                                                                                                            lie in the packed group.
10    An energy stop squashes the speculative search  serious   None needed. The squash clears the owed     ``lane_square`` (73 stops a run with a
      while a SQUARE is owed or in the slot pipe,               SQUAREs and the slot pipe and drops the     SQUARE owed and 91 with one in the slot
      and a stale square or its report reaches the              lane op. ``omp_seq_support`` drops the      pipe, every later job bit-exact). No stop
      next search.                                              report of an ``end_search`` already on the  in these runs met a SQUARE inside the
                                                                array, and the next search starts with      array, because the verdict came before the
                                                                ``new_search``.                             search's first SQUARE reached it.
11    An abort or a watchdog expiry kills the job     serious   None needed. A kill squashes as a stop      ``lane_square`` (17 aborts at 0 to 13, 37,
      while a SQUARE is owed, in the slot pipe or in            does. A SQUARE already in the array         70 and 131 cycles into the victim's first
      the array.                                                reaches the running best, which the drain   search with 3-row passes, and 22 watchdog
                                                                of 32 cycles outlasts and the next job's    limits from 120 to 897 cycles, each
                                                                ``new_search`` clears.                      followed by a job on the same slot checked
                                                                                                            bit-exact). Per run on build 1, 15 to 17
                                                                                                            kills met a SQUARE owed, 15 or 16 one in
                                                                                                            the slot pipe and 12 one in the array, and
                                                                                                            on build 0 11, 6 and 3. ``abort_sweep``
                                                                                                            aborts in steps of 3 cycles over 64-row
                                                                                                            passes and does not aim at a SQUARE.
12    Another micro-op takes the lane multipliers in  serious   None needed. The lane op register holds     ``lane_square`` (every SQUARE exactly four
      the SQUARE's slot, or a SQUARE comes later                one op a slot, a due SQUARE goes ahead of   cycles after its own pass and for that
      than four slots after its pass.                           the next row, and the update program's      pass's group, about 5,800 a run). A copy
                                                                late slots meet no slot                     with the SQUARE one slot late
                                                                (``a_late_inject_free``) and end before a   (``SquareGap`` of ``LaneAccLatency`` + 2
                                                                search. A SQUARE raises no                  in ``omp_seq_fsm``) fails it in its first
                                                                ``prod_valid_o``, so no write-back takes    search. The held-correlation assertion of
                                                                its product (``a_result_wb_with_op``).      ``omp_corr_array`` runs in every test but
                                                                                                            bounds a SQUARE only from below, and the
                                                                                                            watch is off in ``make test``.
13    A column of norm above 2 passes the pivot test  minor     Fixed. The lanes compute every shift from   ``wide_column`` (outside ``make test``)
      and takes a Q scale shift above 18, which                 1 to 31 exactly (the widths were checked    passes on builds 0 and 1, seeds 1 to 3:
      ``numerics.rst`` allows up to 22, but                     in ``omp_ls`` and ``scale_one`` of the      M=64, constant -1 columns, pilots of 0.5 +
      ``omp_ls`` asserted 1 to 18                               slice), so ``a_shift_in_range`` and         0.5j plus a small sparse part, K = 3,
      (``a_shift_in_range``) and the run stopped.               ``a_scale_shift_range`` in                  first pick accepted with s = 64 and t =
                                                                ``omp_orth_lanes`` allowed 1 to 22, now 1   20, checked against the model with Q. In a
                                                                to 23 (``qshift_reach``), and               first run of the case the model also took
                                                                ``numerics.rst`` states the Q bound for
                                                                unit-norm columns only.                     a parallel wide column and found Q columns
                                                                                                            0 and 2 off orthonormal by 0.9999, which
                                                                                                            the unit-norm condition on the Q bound
                                                                                                            covers.
14    An abort or a watchdog expiry reaches the       minor     Fixed in ``omp_seq_fsm``. The kill keeps    ``kill_at_finish`` on builds 0 and 1,
      sequencer in the cycle that hands the job to              the job live through the drain, so the job  outside ``make test`` (27 aborts swept
      its back substitution. The kill cancels the               completes ABORTED or WATCHDOG as a job      cycle by cycle up to the hand-off, one of
      hand-off but left the job marked not live, so             whose back substitution has not finished    them in that cycle, each victim ABORTED
      the drained job's done was pushed with live               must.                                       and checked), which fails on build 1
      low and ``a_finish_once`` stopped the run.                                                            without the fix. ``lane_square`` first hit
                                                                                                            it in its watchdog sweep on build 0.
                                                                                                            Whether the completion was right before
                                                                                                            the fix was not seen, because the
                                                                                                            assertion stops the run.
====  ==============================================  ========  ==========================================  ==========================================

Review of the group copies
--------------------------

Each group of eight slices (``OrthGroupLanes``) now takes the last two
write-back stages, the sweep's busy flag and fold counter, and ``renorm``
and k from flops of its own. This review was made apart from the change's
writing. It worked from the change, ``omp_orth_lanes``, ``omp_orth_stop``,
``omp_orth_slice``, the sequencer's slot pipe and ``microarchitecture.rst``.
No case below fails on the copies. Rows 2 and 3 were gaps in the tests,
closed by two tests added with this review, and row 9 is a broadcast that
the change left shared.

What was run for it, on seed 1 unless a row says otherwise:

- On build 1 (four groups, eight folds) ``smoke``, ``random``, ``reset``,
  ``reset_traffic``, ``abort_running``, ``abort_sweep``, ``back_to_back``,
  ``zero_pilots`` and the two new tests, and on build 5 ``smoke`` and
  ``random``. All passed. ``make lint`` passed on all six builds. The
  default build's tests, ``make elab``, ``make coverage`` and
  ``make mutants-ci`` were not run.
- Fault copies and counters in a copy of the RTL outside the repository,
  on build 1. The counters gave the kills, resets and job starts that met a
  sweep or an energy, the least gap between energies, and the gap from a
  pivot result to its first scale write-back.
- ``synth -flatten`` of ``omp_orth`` at build 1 with Yosys's own mapping.
  Its gate levels compare paths with one another and are not delays.
- The proof of row 1, by SymbiYosys with yices, on a copy of
  ``omp_orth_lanes`` whose only check is the expression of
  ``a_group_copies_agree``. ``async2sync`` stands in for the asynchronous
  reset.

The two new tests run on build 1 outside ``make test``, as
``make run-1-reset_in_sweep`` and ``make run-1-abort_in_sweep``, until CI
has been timed on two cores with them. ``reset_in_sweep``
resets the block on each fold of a sweep in turn and took 20 s.
``abort_in_sweep`` aborts a job just after one of its energies ten times,
fails unless a kill meets a sweep, and took 9 s. It needs a sweep of eight
folds and fails on the other builds with a message that says so.

====  ==============================================  ========  ==========================================  ==========================================
row   failing case                                    severity  fix                                         covering test or run
====  ==============================================  ========  ==========================================  ==========================================
1     A group copy differs from the flop it copies,   serious   None needed. Each stage copy takes          The assertion runs in every top-level
      in its value or its reset, so the slices of               ``wb_q[ProdStage-1]`` and shifts as         test. Fault copies on build 1 fail
      one group take other write-backs, folds or                ``wb_q`` does, each sweep copy repeats the  ``smoke``: group 2's write-back copy one
      shifts than the rest.                                     shared sweep from its own ``renorm``, and   stage late at the first write-back, group
                                                                each copy in ``omp_orth_stop`` repeats the  1's ``renorm`` copy reset to one in the
                                                                old updates of ``renorm_o`` and k,          first cycle after reset, and group 2's
                                                                ``job_start_i`` first. All reset to the     sweep ending a fold early in the first
                                                                shared values on the same reset.            sweep. A k-induction proof of the
                                                                ``a_group_copies_agree`` compares every     assertion's expression over
                                                                field in every cycle. It checks the k       ``omp_orth_stop`` and ``omp_orth_lanes``,
                                                                copies against copy 0, which also feeds     with every input free after one reset
                                                                the energy conversion, so a fault common    cycle, passed at depth 4 on builds 1 and
                                                                to every copy is left to the model.         5, and failed at step 4 with the late
                                                                                                            write-back copy. The proof ran beside the
                                                                                                            repository and is not part of
                                                                                                            ``make formal``.
2     A reset lands in a sweep, and a copy that the   serious   None needed in the RTL. ``reset_in_sweep``  ``reset_in_sweep`` on build 1, outside
      reset misses keeps its group sweeping after               was added, because no earlier test resets   ``make test``: a reset on each of the
      it.                                                       inside a sweep, and a group copy whose      eight folds in turn, which the test
                                                                busy flag is left out of the reset passed   checks, each followed by a job checked
                                                                ``smoke`` on seeds 1 to 3, ``random``,      against the model. It fails on the copy
                                                                ``reset`` and ``reset_traffic`` on build    without a reset. Counted in a copy of the
                                                                1. The power-up cycles before the first     RTL, none of the resets of ``reset`` and
                                                                reset run such a flag down, so the random   ``reset_traffic`` on build 1 came during a
                                                                initial state does not show it.             sweep.
3     An abort or a watchdog expiry lands in a sweep  minor     None needed. No copy has a kill input, so   ``abort_in_sweep`` on build 1, outside
      and stops the sweep in some groups only.                  every group's sweep runs to its end, as     ``make test``: 10 aborts 0 to 4 cycles
                                                                row 4 of the slices review describes for    after one of the victim's first three
                                                                the shared sweep. ``abort_in_sweep`` was    energies, all 10 killed in a sweep, each
                                                                added, because the tests that row names     followed by a job checked against the
                                                                land no kill in a sweep on build 1.         model. On build 1 none of the 40 kills of
                                                                                                            ``abort_sweep`` and not the one of
                                                                                                            ``abort_running`` came during a sweep.
                                                                                                            Watchdog expiries reach the sequencer as
                                                                                                            the same kill and were not aimed at a
                                                                                                            sweep.
4     Two energies come closer together than a        minor     None needed. A copy restarts exactly as     On build 1 the energies of every run above
      sweep, so a copy restarts in the middle of its            the shared sweep does, and                  were at least 26 cycles apart against a
      sweep.                                                    ``a_renorm_after_sweep`` checks the shared  sweep of eight (``back_to_back``,
                                                                sweep.                                      ``random``, ``abort_sweep`` and the
                                                                                                            others, counted in a copy of the RTL). The
                                                                                                            proof of row 1 leaves the energies free.
5     ``job_start_i`` and ``sum_valid_i`` meet in     minor     None needed. The copies keep the old        They never met in the runs on build 1. A
      one cycle.                                                priority: ``renorm`` is set, k holds and    copy that also takes k in that cycle
                                                                the exponent restarts. The slot pipe keeps  passed ``smoke``, so the priority cannot
                                                                the two apart, since a pilot read follows   be seen on this schedule. The proof of row
                                                                the verdict and the finish, or the drain    1 covers the meeting.
                                                                of 32 cycles after a kill.
6     The lane count is not a multiple of eight or    minor     None needed. ``orth_groups`` rounds up,     ``make lint`` on all six builds. slang
      is below eight, so a group is partial or a                and slice l takes group l / 8, so the last  elaborated ``omp_orth`` at 4, 8 and 16
      slice indexes past the copies.                            slice of a group (8g + 7) takes group g     lanes without a warning.
                                                                and the last slice of the build the last
                                                                group. The shipped builds have 32, 64 and
                                                                128 lanes (4, 8 and 16 groups of eight).
                                                                Lanes are a power of two, so only four or
                                                                fewer lanes give a partial group, which is
                                                                then the only one.
7     Build 5 has one fold, so a copy's busy flag     minor     None needed. The slice uses the fold only   ``smoke`` and ``random`` on build 5 (16
      never sets and its fold counter parks at one              with ``renorm``, which is then the cycle    groups), and the proof of row 1 on build
      after the first sweep.                                    of ``renorm`` with fold 0, and the shared   5.
                                                                sweep parks at the same value.
8     Synthesis merges the copies back into one       minor     None needed. Yosys kept four distinct       ``synth -flatten`` of ``omp_orth`` at
      flop, or keeps copies that drive nothing.                 copies of each: per group 12 write-back     build 1 in Yosys 0.69, read as
                                                                flops (kind and fold of two stages), 4 of   ``make elab`` reads the design (12.5 min,
                                                                the sweep and 7 in ``omp_orth_stop``        1.7 GB).
                                                                (``renorm`` and k). ``wreduce`` removed
                                                                the copies' column fields, which have no
                                                                load, in spite of ``keep``. ``opt_merge``
                                                                folded the shared stages 3 and 4, which
                                                                carry no ``keep``, into group 3's copies,
                                                                so in the netlist group 3's copy also
                                                                drives the Q write control. The synthesis
                                                                of the OpenROAD flow was not run.
9     The Q scale shift (``scale_shift_q``) reaches   minor     Open. The shift needs a copy per group as   ``synth -flatten`` at build 1: 89 gate
      every slice from one flop as a shift amount,              well, or its path to the slices' Q word is  levels from ``scale_shift_q`` to
      as deep in the slice as k, and the change                 timed as a multicycle path. The reason for  ``q_wr_data_o``, against 74 from a k copy,
      leaves it shared.                                         that exception would be that the shift is   77 from a ``renorm`` copy and 70 from a
                                                                written at the pivot result at least 5      write-back copy, and up to 2,621 loads on
                                                                cycles before the first ``OrthWbScale``     one bit, against 609 on a bit of a k copy.
                                                                write-back reads it. No timing run shows    The gap of 5 cycles was counted on build 1
                                                                the path failing.                           in ``random``, ``reset_in_sweep`` and
                                                                                                            ``abort_in_sweep``.
10    Another broadcast into every slice (pilot       minor     None needed. ``coef_i``, ``c2_i`` and       ``synth -flatten`` at build 1, gate levels
      write controls, row select, coefficients, the             ``scale_i`` pass only the B operand         from each net to the next flop: 7 from
      scale, the operand selects) is used as deeply             select, the pilot controls one compare and  ``coef_q``, ``scale_q`` and ``a_sel_i``, 9
      as the copied controls.                                   the first arm of the residual's write       from ``b_sel_i``, 15 from ``wb_i``, 13 to
                                                                select, ``a_sel_i`` and ``b_sel_i`` the     18 from the pilot controls, 25 from
                                                                last operand select, ``wb_i`` the column    ``m_i``, 27 from ``fold_i`` and 30 from
                                                                load, and ``fold_i`` and the row select a   ``row_i``, with up to 6,764 and 5,675
                                                                fold select and at most one rounding add.   loads on a bit of the last two.
                                                                ``fold_i`` and ``row_i`` carry the most
                                                                loads of any net and each comes from one
                                                                flop of the slot pipe, but their paths are
                                                                less than half as deep as the copied ones.
                                                                The row select's depth lies in the shared
                                                                LANES:1 select, which copies would not
                                                                shorten.
====  ==============================================  ========  ==========================================  ==========================================

Review of the broadcast row pipeline
------------------------------------

The broadcast row is now selected in three registered stages per group of
eight slices and issued four cycles ahead of the op. The operand selects,
fold, write-back kind and c2 column come from the slot pipe one stage
early and are registered per group with the squash, the pilot row and M
are registered per group one cycle after the pilot buffer, and the
coefficients, the scale and the Q scale shift have copies per group. This
review was made apart from the change's writing, from the requirements,
the architecture, ``microarchitecture.rst`` (orthogonalizer lanes, the
renormalization sweep, the broadcast row and the sequencer's slot pipe),
``numerics.rst`` and ``interface.rst``. It did not read the RTL bodies.
No case below fails on the change. Row 13 is a figure of the README that
the change leaves stale.

We worked these cases through cycle by cycle: a squash of the slot pipe
while rows are in the row stages, a kill, an abort or a reset while the
row select, the operand copies, the c2 bypass or the pilot copies are in
flight, the first search row after E0 and after each update program, the
last row of a fold, M not a multiple of LANES, the packed last group,
back-to-back jobs whose next pilots load while the previous job's last
rows are in flight, the group copies of the Q scale shift, the
coefficients and M, and the cycle figure.

Two tests were added for these cases, both on build 1 in ``make test``.
Each runs job A (slot 0, M = 37, N = 40, K = 2) and behind it job B
(slot 1, M = 13, N = 36, K = 2) with a fixed read latency, so that every
round repeats the timing of a calibration round, and writes nonzero words
after each job's pilots.

- ``kill_across_handoff`` aborts A one cycle apart over 49 cycles across
  the end of its run and B's start, and then aborts B every second cycle
  over its pilot load, E0 and first search with job C behind it. Whether
  a kill of A came before or after the hand-off is read from B's result
  write, which a kill on the array delays by its drain. The counts of
  kills that met a search come from the testbench's probes of the
  sequencer and are only reported. It took 27 s (4,515 checks).
- ``reset_across_handoff`` resets the block at 17 points 3 cycles apart
  across the same hand-off, each followed by A and B. It took 17 s (1,965
  checks).

``kill_across_handoff`` passed on seeds 1 to 3 and ``reset_across_handoff``
on seed 1, both on build 1. ``smoke``, ``back_to_back``,
``abort_backsub``, ``abort_running``, ``zero_pilots`` and ``shapes`` also
passed on seed 1 of build 1. The default build's tests, ``make lint``,
``make elab``, ``make coverage``, the synthesis and the other builds were
not run for this review.

====  ==============================================  ========  ==========================================  ==========================================
row   failing case                                    severity  fix                                         covering test or run
====  ==============================================  ========  ==========================================  ==========================================
1     A stop verdict or a kill squashes the slot      serious   None needed. A row is read only by the B    Every job that stops on a verdict, since
      pipe while rows are in the three row stages,              operand select of its own slot, four        its speculative search has rows in flight.
      and a later op takes a stale row.                         cycles after its issue. The squash removes  ``kill_across_handoff`` on build 1: 18
                                                                the slots in slot stages 2 to 4, so the B   kills of A on the array one cycle apart, 7
                                                                select of a row in the row stages never     of them in its search, and 16 kills of B,
                                                                comes, and every later search row brings    11 of them in its search, each followed by
                                                                its own row through the stages.             jobs checked against the model.
2     The previous job is killed in its back          serious   None needed. Only a stop verdict or a kill  ``kill_across_handoff``: 31 kills of A one
      substitution while the next job's pilots pass             of the array job squashes the slot pipe,    cycle apart from the hand-off on, each A
      the pilot copies, its E0 DOT runs or its first            and the command's squash is that squash.    ABORTED, and B checked against the model
      rows are in the row stages, and the kill                                                              with its result write at the cycle of the
      squashes the next job's slots.                                                                        run without an abort, so no slot of B was
                                                                                                            dropped.
3     A reset lands while rows are in the row         serious   None needed. ``a_group_copies_agree``       ``reset_across_handoff`` on build 1: 17
      stages, the operand or pilot copies are loaded            compares every control copy with its        resets 3 cycles apart, from 18 cycles
      or a c2 bypass is taken, and a copy left from             shared value in every cycle, the first      before the hand-off to 30 after it, each
      before the reset acts on the next job.                    after a reset too. The row stages and the   followed by A and B checked against the
                                                                coefficient copies hold data that only      model, with A's result write at the cycle
                                                                their own slot reads, and no slot outlives  of a clean start.
                                                                a reset.
4     The first search after E0 or after an update    serious   None needed. With ``renorm`` in cycle t,    ``a_row_renormalized`` (no slack, as
      program reads a row before its fold is                    fold f is shifted in cycle t + f. The       ``microarchitecture.rst`` states) in every
      shifted, since the row is now read three                  first row is read in cycle t + 1, a row of  top-level test, at every search after an
      cycles ahead of the op.                                   fold f no earlier than t + 1 + f * LANES,   energy. The new tests run two such
                                                                and an ``OrthBRbFold`` operand of the       searches a job and a third that the
                                                                packed group reads fold f in cycle t + 3 +  verdict squashes.
                                                                f or later, because the search starts one
                                                                cycle later than before.
5     A search crosses the last row of a fold, or M   serious   None needed. Stage 1 decodes one row index  The new tests at M = 37 (5 rows in the
      is not a multiple of LANES, and the group                 a cycle into each group's hit flag, fold    second fold) and M = 13 on 32 lanes, and
      registers of stage 1 send the row to the wrong            and lane in group. Exactly one group holds  ``shapes`` on build 1.
      group or none.                                            row m, group (m mod LANES) / 8, and the OR
                                                                over the groups passes it. Rows at or
                                                                above M are never issued.
6     The packed last group's ``DOT_SEARCH`` follows  minor     None needed. ``DOT_SEARCH`` takes           N = 40 and N = 36 in the new tests (8 and
      the last full group and takes the stale row               ``OrthBRbFold`` through the operand         4 packed atoms), ``shapes`` on build 1.
      register.                                                 copies, and no B select of it reads the
                                                                row register.
7     A reorthogonalization coefficient c2(j) is      serious   None needed. The select at slot stage 4     B (M = 13, one fold, K = 2) in both new
      written in the cycle its first MAC's column is            with the same-cycle bypass sees every       tests, coefficients and Q bit-exact, and
      selected, now one stage earlier, and the MAC              write up to the cycle before the operand    every test with M at most LANES and K of 2
      takes the old c2(j).                                      stage, as the old select at the operand     or more.
                                                                stage did. With one fold the DOTs and MACs
                                                                both take one column a cycle, so the
                                                                bypass can serve every column.
8     The pilot row reaches the residual one cycle    serious   None needed. The E0 DOT's ``OrthARm`` and   B (M = 13, one fold, four pilot rows) in
      later, and the E0 DOT of a one-fold job reads             ``OrthBRm`` operands take the slice's next  the new tests, ``shapes`` (M of 1) on
      its fold before the last pilot row is in.                 state, which holds the last row. With more  build 1.
                                                                folds the fold of the last row is read F -
                                                                1 cycles later.
9     Jobs of different M follow each other, and the  serious   None needed. M is copied with the pilot     The new tests alternate M = 37 and 13,
      new job's pilot load cuts its rows at the M of            row, so each job's pilot load cuts its      both with three words after the last pilot
      the job before, so words after its last pilot             rows at its own M.                          in its beat, and write nonzero words after
      reach the residual.                                                                                   every job's pilots. E0 and every result
                                                                                                            matched the model.
10    The next job's pilots load while the previous   minor     None needed. A row in the stages only       Every round of the new tests (A stops on K
      job's squashed rows are still in the row                  reads the residual, and its value is        inside its speculative search and B's
      stages.                                                   dropped. The pilot write comes in slot      pilots follow), ``back_to_back`` on build
                                                                stage 5 of a slot issued after the squash.  1. Whether B's first pilot write came
                                                                                                            within three cycles of A's squash was not
                                                                                                            observed.
11    A group copy of the scale, the Q scale shift    serious   None needed. The scale and the shift are    ``a_coef_copies_agree`` and the model's
      or a coefficient is taken a cycle after the               written at the pivot result 5 or more       coefficients and Q in every top-level
      shared value and misses its first use.                    cycles before the first ``OrthWbScale``     test.
                                                                reads them in the runs counted for row 9
                                                                of the group copies review, so even a copy
                                                                one cycle late is in time.
                                                                ``a_coef_copies_agree`` compares each
                                                                coefficient copy in the cycles it is used,
                                                                and a late MGS coefficient would change
                                                                every job of K of 2 or more.
12    The change puts ``cycle_target`` at 11,461      minor     None needed. At K = 16 the plan adds 16     A probe on the RTL before and after the
      cycles a job, from 11,445, with one cycle                 cycles a job: one after E0 and one after    change, outside the repository, on build 1
      after E0 and one per update program.                      each of the 15 update programs that a       (M = 128, N = 512, K = 16, read latency
                                                                search follows. The 16th update program's   20, three jobs behind one doorbell):
                                                                search is speculative and the K_REACHED     37,565 and 37,581 cycles between result
                                                                verdict squashes it, so its later start     writes, and the first job's result write
                                                                moves nothing. 11,445 + 16 = 11,461, which  16 cycles later, so the job start adds no
                                                                leaves 1,039 cycles (8.3 %) under 12,500.   cycle. ``cycle_target`` on build 0 was not
                                                                                                            run.
13    The README gives 11,445 cycles a job for        minor     ``cycle_target`` rerun (11,461 cycles a     ``cycle_target`` on build 0 in ``make
      ``cycle_target`` and 11,444 for the jobs of               job in ``make test``). ``make               test``, ``make load-beside-jobs``.
      ``make load-beside-jobs``. Both were measured             load-beside-jobs`` not rerun, listed in
      before this change, which adds 16 cycles a job            the README's known issues.
      (row 12).
====  ==============================================  ========  ==========================================  ==========================================

Review of the ring pointer and kill drain fixes
-----------------------------------------------

Two faults were fixed in units that had been laid out. An SQ_TAIL write
equal to SQ_HEAD is now refused while the descriptor read of entry
SQ_HEAD is in flight, a CQ_HEAD write is checked against the completion
entries that the consumed jobs and a read in flight reserve, and no
descriptor read starts in the access cycle of either write. A kill's
drain now waits for a pivot result still owed to the killed job, and the
kill is acknowledged once the drain's 32 cycles are over. This review was
made apart from the writing of both fixes, from ``interface.rst``,
``microarchitecture.rst`` and the RTL, after the first sequencer commit
and again after the second.

We worked these cases through cycle by cycle and ran each on build 1
with throwaway testbench code outside the repository: an SQ_TAIL write
back to SQ_HEAD in the setup cycle of a read start, across the end of
one read and the start of the next, after CTRL.ENABLE clears and after
an ABORT of the entry being read; CQ_HEAD written 256 behind a read in
flight; 800 rounds of random SQ_TAIL and CQ_HEAD rewinds, ENABLE toggles
and APB gaps with AR ready withheld a quarter of cycles; a checker built
from the APB and AXI traffic alone over 49 runs (6,876 descriptor reads
and 6,818 completion writes); a kill in every sequencer state (462
rounds, 103 of them with a pivot result owed); a reset inside a drain
with a pivot owed; and the longest drain behind a 32-column solve. Every
job read was issued exactly 4 cycles before its ARVALID rose while the
AR channel was idle (5,662 descriptor and 4,284 pilot reads), and up to
9 cycles with another request held on AR. The runs found no fault in the
RTL as it stands. Row 5 was a fault of the first sequencer commit, which
the second fixed before this review ended.

====  ==============================================  ========  ==========================================  ==========================================
row   failing case                                    severity  fix                                         covering test or run
====  ==============================================  ========  ==========================================  ==========================================
1     The ring fetch proof checked an SQ_TAIL write   minor     The harness takes SQ_HEAD, sq_commit and    ``make formal`` (ring_fetch). Without the
      against SQ_HEAD and sq_commit of the access               CQ_TAIL from the setup cycle, two cycles    gate the proof fails at step 4.
      cycle, where no read starts, so with                      before the new pointer lands, as the        ``a_no_start_on_pointer_write`` and
      ``!pointer_write_i`` removed from                         registers do.                               ``tail_behind_read`` fail without it in
      ``start_fetch`` it still passed.                                                                      simulation.
2     The proof moved CQ_HEAD only forward and        minor     The harness writes CQ_HEAD in either        ``make formal`` (ring_fetch): a CQ_HEAD
      bounded no reserved completion entries, so a              direction as the registers allow and        rule with the CQ_TAIL window alone fails
      CQ_HEAD rule with the CQ_TAIL window alone                asserts ``(sq_commit - CQ_HEAD) mod 512 <=  at step 4. ``a_reserved_window`` and the
      passed it.                                                256``.                                      CQ_HEAD case of ``tail_behind_read``.
3     With the new host the covers are first          minor     Depth 28 (about 15 s), and the steps in     A cover run outside ``make formal``
      reached one step later, so two jobs held by               ``microarchitecture.rst``.                  (smtbmc, yices, depth 30): steps 9, 15,
      the sequencer (step 25) fell outside depth                                                            16, 18, 18 and 25.
      24.
4     A kill of a job whose pivot op waits in the     serious   The drain also waits until no pivot result  ``kill_in_pivot`` (``make test``, build
      output register of ``omp_seq_ls`` or in the               is owed (``pivot_owed``).                   1), ``a_pivot_expected`` and the drain
      LS unit ends its drain after 32 cycles, and                                                           assertions. An abort swept over 70 cycles
      the next job takes the pivot result as its                                                            from a job's norm step with the next job
      own.                                                                                                  prefetched failed before the fix and
                                                                                                            passes.
5     A drain waiting for a pivot held behind an      serious   The kill is acknowledged once the 32        Not in ``make test``. Aborts of the
      earlier job's solve keeps the job manager's               cycles are over, also while a pivot is      killed job and then of the solving job on
      one kill open, so an abort of the solving                 owed, and the job completes when the        build 1: the next job read came 1,205
      job waits for the end of the solve it should              result is back.                             cycles after the second abort with the
      stop: 1,264 cycles at K_MAX 32 and 4,525 at                                                           first commit and 53 after the second.
      K_MAX 64, past the 2,000-cycle bound.
6     The note gave the longest drain as 1,300        minor     ``microarchitecture.rst`` gives the K_MAX   ``omp_ls_backsub`` alone: 1,261 cycles
      cycles, which holds at K_MAX 32 only.                     64 figure (about 4,560 cycles), which       from start to done at 32 columns and
                                                                moves no job read.                          4,525 at 64.
7     On the 64-atom build an abort of the job        minor     Open, listed in the README's known issues.  The same aborts on build 1 (next read
      behind a 64-atom solve gives the next job                 Neither fix causes it.                      1,207 cycles after the abort).
      read about 4,530 cycles after the abort write,
      because both places are held until the solve
      ends, and the interface leaves "when such a
      read is due" undefined.
====  ==============================================  ========  ==========================================  ==========================================
