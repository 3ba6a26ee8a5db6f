Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it and worked from the requirements and the plan alone. Each row is a
failing case they showed, with the fix taken into the plan and the test or
run that covers it. A test named as "planned" has not been written or run
yet and stands in the known issues of the README. The tests named here are
those of ``make test``.

First review
------------

====  ===================================================  ========  ==========================================  =====================================
#     failing case                                         severity  fix                                         covering test
====  ===================================================  ========  ==========================================  =====================================
1     A padded layout of the last atom group rejects       serious   The last partial group is packed column by  planned: ``capacity`` (M=255 N=514,
      legal dictionaries (M=200, N=650 needs 1,200                   column and searched through the adder       M=200 N=650, worst case at LANES=32)
      words per bank against 1,024).                                 tree. Every M*N up to 131,072 fits.
2     Words never written by a load are read (padding      serious   Per-bank read mask from the sequencer, and  planned: ``random_init`` (random RAM
      lanes, rows above M, the scrubber's walk), and               a load writes zero codewords over its       contents, loads, jobs, full scrub:
      random RAM contents decode as double-bit errors.               whole slot first.                           zero ECC events)
3     A kill without a job identity stops the wrong job    serious   Kill, acknowledgement, job done and ECC     planned: ``abort_prefetched``,
      while two jobs share the datapath.                             flags carry the ring index.                 ``abort_backsub``
4     A watchdog started at admission charges a            serious   The count starts when the array is free     planned: ``watchdog_b2b``
      prefetched job for the job ahead of it.                        for the job.
5     A dead prefetched job holds its place until the      serious   Dead jobs retire into an in-order pending   planned: ``pilot_error_prefetched``
      running job ends, breaking the 2,000-cycle bound.              completion queue at once.
6     Load bursts of 256 beats, 8 outstanding, delay a     serious   At most two load bursts of at most 64       planned: ``abort_during_load``
      job's descriptor read by about 3,000 cycles.                   beats outstanding.
7     The next job overwrites a result still being         serious   Result state is double-buffered per job.    planned: ``result_backpressure``
      written out.
8     A load start lands between a descriptor read and     minor     Slot check ordered against load start in    planned: ``load_check_race``
      its check.                                                     one cycle.
9     A failed completion write leaves last lap's entry    minor     Phase bit, error log with tag and status,   planned: ``completion_write_error``
      in place.                                                      and a sequence number (second review,
                                                                     case 3).
10    A one-word pilot buffer takes 128 cycles to empty.   minor     128-bit buffer, four pilots a cycle.        ``cycle_target`` (11,394 cycles a job)
11    The cycle table left out about 200 cycles.           minor     Rows added, margin about 10 %.              ``cycle_target`` (11,394 cycles a job)
12    A 16x18 multiplier cannot square the accumulator.    minor     18x18 multipliers and a stated shift.       ``dv/unit/corr_array`` saturation
                                                                                                                 and shift cases, and the top-level
                                                                                                                 tests against the model
13    R counts the first pass's rounding twice.            minor     R holds the sum of the coefficients         top-level tests, coefficients
                                                                     actually subtracted.                        bit-exact against the model
14    The energy test skipped E0.                          minor     The energy test runs on E0.                 ``zero_pilots``
====  ===================================================  ========  ==========================================  =====================================

Second review
-------------

====  ===================================================  ========  ==========================================  =====================================
#     failing case                                         severity  fix                                         covering test
====  ===================================================  ========  ==========================================  =====================================
1     A load of M=256, N=1,024 passes the per-field        serious   The load's shape is checked before any      planned: ``load_bad_shape``
      limits but needs twice a slot, and its writes                  state change. A refused load reports
      land in the other slot.                                        BAD_SHAPE and changes no slot.
2     Pilot beats of an aborted prefetched job arrive      serious   The prefetch place and the pilot buffer     planned: ``abort_prefetched_pilots``
      after the next job's pilot read started and are               are freed only after the retired job's
      taken as its pilots.                                           last read response.
3     One phase bit cannot tell a stale entry two laps     serious   Every completion carries a 32-bit           planned: ``completion_write_error``
      old from a new one after a failed write.                       sequence number, and the host clears the
                                                                     ring before enabling the engine.
4     A healthy job expires its watchdog while it waits    serious   The watchdog pauses while the job waits     planned: ``watchdog_slow_predecessor``
      for a slow write of the job ahead of it.                       only for an earlier job.
====  ===================================================  ========  ==========================================  =====================================
