Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it and worked from the requirements and the plan alone. Each row is a
failing case they showed, with the fix taken into the plan and the test or
run that covers it. The tests named here are those of ``make test`` on the
default build unless another build or target is named, and a test that
fails on the design as it stands is listed in the known issues of the
README.

First review
------------

======  =====================================================  ==========  ============================================  ========================================
#       failing case                                           severity    fix                                           covering test
======  =====================================================  ==========  ============================================  ========================================
1       A padded layout of the last atom group rejects legal   serious     The last partial group is packed column by    ``capacity`` (M=255 N=514 and M=200
        dictionaries (M=200, N=650 needs 1,200 words per bank              column and searched through the adder tree.   N=650, descriptor check across M), and
        against 1,024).                                                    Every M*N up to 131,072 fits.                 ``capacity`` on build 1 (LANES=32, M=255
                                                                                                                         N=514 and M=187 N=700)
2       Words never written by a load are read (padding        serious     Per-bank read mask from the sequencer. A      ``random_init``, ``scrub_extent``,
        lanes, rows above M, the scrubber's walk), and random              load fills the words a job can read and it    ``fill_beside_jobs``, and the bank
        RAM contents decode as double-bit errors.                          does not write, and the scrubber walks only   monitor of every test (a read of an
                                                                           the loaded extent.                            unwritten word fails)
3       A kill without a job identity stops the wrong job      serious     Kill, acknowledgement, job done and ECC       ``abort_prefetched``, ``abort_backsub``
        while two jobs share the datapath.                                 flags carry the ring index.
4       A watchdog started at admission charges a prefetched   serious     The count starts when the array is free for   ``watchdog_b2b`` (limit just above one
        job for the job ahead of it.                                       the job.                                      job's run), ``watchdog_expiry``
5       A dead prefetched job holds its place until the        serious     Dead jobs retire into an in-order pending     ``pilot_error_prefetched``,
        running job ends, breaking the 2,000-cycle bound.                  completion queue at once.                     ``abort_prefetched``
6       Load bursts of 256 beats, 8 outstanding, delay a       serious     At most two load bursts of at most 64 beats   ``abort_during_load`` (42 cycles to the
        job's descriptor read by about 3,000 cycles.                       outstanding, and job reads always find a      next descriptor read while a load
                                                                           free read slot.                               streams)
7       The next job overwrites a result still being written   serious     Result state is double-buffered per job.      ``result_backpressure`` (K=32 then K=1
        out.                                                                                                             with write ready withheld)
8       A load start lands between a descriptor read and its   minor       Slot check ordered against load start in one  ``load_check_race`` (load starts from 24
        check.                                                             cycle.                                        cycles before to 24 after the descriptor
                                                                                                                         data)
9       A failed completion write leaves last lap's entry in   minor       Phase bit, error log with tag and status,     ``completion_write_error``
        place.                                                             and a sequence number (second review, case
                                                                           3).
10      A one-word pilot buffer takes 128 cycles to empty.     minor       128-bit buffer, four pilots a cycle.          ``cycle_target``
11      The cycle table left out about 200 cycles.             minor       Rows added, margin about 10 %.                ``cycle_target``
12      A 16x18 multiplier cannot square the accumulator.      minor       18x18 multipliers and a stated shift.         ``dv/unit/corr_array`` saturation and
                                                                                                                         shift cases, and every top-level test
                                                                                                                         against the model
13      R counts the first pass's rounding twice.              minor       R holds the sum of the coefficients actually  every top-level test (coefficients and Q
                                                                           subtracted.                                   bit-exact against the model, Q
                                                                                                                         orthonormality bound)
14      The energy test skipped E0.                            minor       The energy test runs on E0.                   ``zero_pilots``, ``corner_stops``
======  =====================================================  ==========  ============================================  ========================================

Second review
-------------

======  =====================================================  ==========  ============================================  ========================================
#       failing case                                           severity    fix                                           covering test
======  =====================================================  ==========  ============================================  ========================================
1       A load of M=256, N=1,024 passes the per-field limits   serious     The load's shape is checked before any state  ``load_bad_shape`` (both slots compared
        but needs twice a slot, and its writes land in the                 change. A refused load reports BAD_SHAPE and  word for word), ``load_refused``
        other slot.                                                        changes no slot.
2       Pilot beats of an aborted prefetched job arrive after  serious     The prefetch place and the pilot buffer are   ``abort_prefetched_pilots``
        the next job's pilot read started and are taken as                 freed only after the retired job's last read
        its pilots.                                                        response.
3       One phase bit cannot tell a stale entry two laps old   serious     Every completion carries a 32-bit sequence    ``completion_write_error``
        from a new one after a failed write.                               number, and the host clears the ring before
                                                                           enabling the engine.
4       A healthy job expires its watchdog while it waits for  serious     The watchdog pauses while the job waits only  ``watchdog_slow_predecessor``
        a slow write of the job ahead of it.                               for an earlier job, for the LS unit, a
                                                                           result set or its turn to write.
======  =====================================================  ==========  ============================================  ========================================

Review of the landed design
---------------------------

The landed job path was read unit by unit, and the top-level tests added
since then found more faults (rows 6 to 11).

======  =====================================================  ==========  ============================================  ========================================
#       failing case                                           severity    fix                                           covering test
======  =====================================================  ==========  ============================================  ========================================
1       Reset is low at time zero, so flops that start random  minor       Every reset of the testbench has an           ``smoke`` and ``random`` on simulator
        see no asserting edge and the reset checks fire with               asserting edge after time zero, and the       seeds 1 to 4, ``random-seed2`` in every
        some simulator seeds.                                              checks start from it.                         run
2       A load beside running jobs waits for a whole-slot      minor       Only the packed group's last row is filled,   ``fill_beside_jobs``, ``make load-
        zero fill before its first column write.                           and the scrubber walks the loaded extent.     beside-jobs``
3       Corrections in the Q store and the pilot buffer are    minor       The sequencer reports both RAMs' findings     ``ecc_qstore``, ``ecc_pilot``,
        not counted, for want of a port.                                   with the ring index.                          ``ecc_last``
4       An error-log entry of a failed write carries only the  minor       Every entry carries a source code.            every error test checks the source of
        job's status, so it cannot be told from the job's own                                                            its entry
        fault.
5       The APB manager never issues back-to-back transfers.   minor       The bus model issues back-to-back transfers   ``registers_b2b``, ``reset_b2b``,
                                                                           and random gaps.                              ``doorbell_b2b``
6       A job whose pilot read hangs is never caught by its    serious     The count starts in the first cycle the       ``watchdog_expiry``
        watchdog, because the count started with the pilots.               array is free for the job.
7       LOAD_STATUS read in the transfer right after a START   minor       The status reads BUSY, or BAD_SHAPE for a     ``registers_b2b``
        shows the previous load's status.                                  refused shape, from the cycle after the
                                                                           write.
8       A job checked in the cycle of a START that is then     minor       Only a start that the dictionary store takes  ``refused_load_race`` (refused shape and
        refused with BAD_SHAPE completes DICT_NOT_READY,                   counts in the descriptor check. The register  refused START while a load runs, landed
        although no slot changed.                                          file applies the store's shape rule at the    on the check's cycle and 3 cycles either
                                                                           START write.                                  side)
9       A burst with several errored beats could count and     minor       The specification counts errored transfers    ``burst_pilot_errors``,
        log once per beat; the specification did not say.                 and logs one entry per transfer, and a load   ``burst_load_errors``,
                                                                           reads to its end before READ_ERROR.           ``burst_write_errors``
10      The scrubber read a double-bit word twice in one step  minor       The scrubber leaves a row at once when its    ``fuzz`` (random fault test); a word
        and counted it once in CNT_ECC_FATAL.                              last flagged bank holds a double-bit word.    below another flagged bank of its row is
                                                                                                                         still read twice and counted once (known
                                                                                                                         issue)
11      A kill squashed the lane op at the operand stage but   serious     A squash drops the write-back of a lane       ``abort_sweep`` (40 aborts over a job's
        not its orthogonalizer write-back, so a product the                result together with its op.                  run; fails on the design without the fix),
        array never computed was written into the working                                                                ``fuzz-seed4`` on build 1, which first
        column, the residual or the Q store.                                                                             showed it
======  =====================================================  ==========  ============================================  ========================================
