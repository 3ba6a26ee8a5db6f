Interface
=========

The host talks to the engine through a 32-bit APB4 register port and
through two rings in memory. Jobs are 64-byte descriptors in a 256-entry
submission ring, and every consumed descriptor produces exactly one
16-byte entry in a 256-entry completion ring. The engine reads
descriptors, pilots and dictionaries and writes results over one 128-bit
AXI4 manager port, and raises one level interrupt. Dictionaries are loaded
into one of two slots through registers, beside running jobs.

Builds
------

A build is one value of the ``Cfg`` parameter (``omp_cfg_t``) of
``omp_top``. The limits below are called M_MAX, N_MAX and K_MAX in this
note, and software reads them from BUILD_LANES_K and BUILD_M_N. In every
build a slot holds 131,072 entries.

=====  =====  =====  =====  =====
build  LANES  K_MAX  M_MAX  N_MAX
=====  =====  =====  =====  =====
0      128    32     256    1024
1      32     32     256    1024
2      64     32     256    1024
3      128    8      256    1024
4      128    64     256    1024
5      128    32     64     1024
=====  =====  =====  =====  =====

Build 0 is the default (``DefaultCfg``).

Ports
-----

==============  ======  ===========  =============================================
port            dir     type         meaning
==============  ======  ===========  =============================================
``clk_i``       in      logic        the only clock, 400 MHz target
``rst_ni``      in      logic        asynchronous active-low reset
``apb_req_i``   in      apb_req_t    APB4 request (paddr, pprot, psel, penable,
                                     pwrite, pwdata, pstrb)
``apb_rsp_o``   out     apb_rsp_t    APB4 response (pready, prdata, pslverr)
``axi_req_o``   out     axi_req_t    AXI4 manager request (aw, aw_valid, w,
                                     w_valid, b_ready, ar, ar_valid, r_ready)
``axi_rsp_i``   in      axi_rsp_t    AXI4 manager response (aw_ready, w_ready,
                                     b, b_valid, ar_ready, r, r_valid)
``irq_o``       out     logic        level interrupt, active high
==============  ======  ===========  =============================================

The bus structs are type parameters of ``omp_top`` and are accessed by
field name, so any struct with the same field names can be used. The
defaults in ``omp_pkg`` have a 32-bit PADDR, a 4-bit AXI ID, a 48-bit AXI
address and 128-bit AXI data. PPROT is ignored.

Reset
-----

There is one clock and one reset domain. ``rst_ni`` asserts
asynchronously, and its release is synchronized through two flops, so the
engine leaves reset on the second rising edge of ``clk_i`` after
``rst_ni`` rises, and its flops first change on the third. PREADY and
every AXI valid and ready are low until that third edge, so no port
accepts a transfer before it. An APB transfer may start in any cycle. One
whose access phase begins before the third edge is answered with PREADY
in the cycle that the third edge starts, and from then on the APB port
has no wait states.

Reset returns every register to its reset value, clears both ring
pointers, the completion sequence and the phase, the error log and the
counters, and leaves both dictionary slots EMPTY, because RAM contents
are not trusted after reset. The AXI interconnect and memory must be reset
together with the engine, so that no response from before the reset
arrives after it.

Registers
---------

All registers are 32 bits wide at word-aligned offsets. The engine decodes
PADDR[11:0] only, so the map repeats every 4 KiB. Out of reset the APB
port has no wait states. A read returns the register as it stood in the
cycle of the transfer's setup phase, and a write takes effect in the cycle
after its access phase. Bits not listed read as zero and are ignored on a
write.

=======  ===================  ======  ===========  ===========================================
offset   name                 access  reset        fields
=======  ===================  ======  ===========  ===========================================
0x000    ID                   RO      0x4F4D5031   engine identifier (ASCII "OMP1")
0x004    BUILD_LANES_K        RO      build        [15:0] LANES, [31:16] K_MAX
0x008    BUILD_M_N            RO      build        [15:0] M_MAX, [31:16] N_MAX
0x00C    CTRL                 RW      0            [0] ENABLE, fetch submissions
0x010    STATUS               RO      0            [0] BUSY, [1] LOAD_BUSY
0x020    SQ_BASE_LO           RW      0            submission ring base [31:0], 64-byte aligned
0x024    SQ_BASE_HI           RW      0            [15:0] base [47:32]
0x028    SQ_TAIL              RW      0            [8:0] tail (doorbell)
0x02C    SQ_HEAD              RO      0            [8:0] head
0x030    CQ_BASE_LO           RW      0            completion ring base [31:0], 16-byte aligned
0x034    CQ_BASE_HI           RW      0            [15:0] base [47:32]
0x038    CQ_TAIL              RO      0            [8:0] tail
0x03C    CQ_HEAD              RW      0            [8:0] head
0x040    IRQ_STATUS           W1C     0            [0] COMPLETION, [1] ERROR, [2] LOAD_DONE
0x044    IRQ_ENABLE           RW      0            same bits as IRQ_STATUS
0x048    WATCHDOG_LIMIT       RW      0x000F4240   cycles, 0 disables the watchdog
0x04C    ABORT                WO      0            [7:0] ring index of the job to abort
0x050    PIVOT_THRESHOLD      RW      0x3A800000   binary32, 2^-10 at reset
0x054    REJECT_LIMIT         RW      4            [7:0] pivot rejections allowed per job
0x058    STALL_RATIO          RW      0            binary32 rho
0x05C    CQ_SEQUENCE          RO      1            sequence number of the next completion
0x060    LOAD_SRC_LO          RW      0            load source [31:0], 16-byte aligned
0x064    LOAD_SRC_HI          RW      0            [15:0] source [47:32]
0x068    LOAD_SHAPE           RW      0            [15:0] M, [31:16] N
0x06C    LOAD_DICT_ID         RW      0            dictionary ID
0x070    LOAD_CRC             RW      0            expected CRC-32 of the dictionary image
0x074    LOAD_CTRL            WO      0            [0] START, [1] ABORT, [8] SLOT
0x078    LOAD_STATUS          RO      0            [3:0] load status, [8] slot of the last START
0x080    SLOT0_STATE          RO      0            [1:0] slot state
0x084    SLOT0_SHAPE          RO      0            [15:0] M, [31:16] N
0x088    SLOT0_DICT_ID        RO      0            dictionary ID
0x090    SLOT1_STATE          RO      0            as slot 0
0x094    SLOT1_SHAPE          RO      0            as slot 0
0x098    SLOT1_DICT_ID        RO      0            as slot 0
0x0A0    ERRLOG_STATUS        RO      0            [4:0] entries held, [31:16] entries lost
0x0A4    ERRLOG_ENTRY0        RO      0            oldest entry: [7:0] code, [15:8] ring index,
                                                   [16] kind (0 job, 1 dictionary),
                                                   [28:24] source
0x0A8    ERRLOG_ENTRY1        RO      0            job tag, or dictionary ID
0x0AC    ERRLOG_ENTRY2        RO      0            detail: [0] slot, [8:1] bank, [31:16] bank
                                                   address
0x0B0    ERRLOG_POP           WO      0            any write removes the oldest entry
0x0C0    CNT_JOBS             RO      0            completions
0x0C4    CNT_JOB_ERRORS       RO      0            completions with a status other than OK
0x0C8    CNT_ECC_CORRECTED    RO      0            corrected reads and scrub write-backs
0x0CC    CNT_ECC_FATAL        RO      0            reads with a double-bit error
0x0D0    CNT_AXI_ERRORS       RO      0            transfers that got SLVERR or DECERR
0x0D4    CNT_WATCHDOG         RO      0            watchdog expiries
0x0D8    CNT_ABORTS           RO      0            ABORT writes that killed a job
0x0DC    CNT_ABORTS_IGNORED   RO      0            ABORT writes that named no live job
0x0E0    CNT_PIVOT_REJECTS    RO      0            pivot rejections
0x0E4    CNT_LOAD_FAILS       RO      0            loads that ended other than OK
0x0E8    CNT_COMPLETION_ERR   RO      0            failed completion-entry writes
0x100    SCRUB_INTERVAL       RW      0            cycles between scrub steps, 0 stops
=======  ===================  ======  ===========  ===========================================

Write-only registers read as zero, and so do ERRLOG_ENTRY0 to 2 while
the log is empty. Counters saturate at 0xFFFFFFFF and the lost count at
0xFFFF. Only reset clears them. Events of one counter in the same cycle
all count. The counters are defined in `Faults`_.

STATUS.BUSY is set while a descriptor is being read or checked, or a
consumed job has no completion yet (SQ_HEAD differs from CQ_TAIL).
STATUS.LOAD_BUSY is set from the cycle after an accepted START write
until the load ends. A START refused with BAD_SHAPE never sets it.

The datapath reads PIVOT_THRESHOLD, REJECT_LIMIT and STALL_RATIO each
time it uses them, so a write while a job runs takes effect within that
job. When every job must see one setting, the host changes them only
while STATUS.BUSY is clear.

An access gets PSLVERR, and a write then has no effect, when:

- the address is unmapped or not word-aligned,
- a write goes to a read-only register, or has PSTRB other than ``1111``,
- SQ_BASE_LO is not 64-byte aligned, CQ_BASE_LO or LOAD_SRC_LO is not
  16-byte aligned, or any of the four ring base registers is written
  while CTRL.ENABLE is set,
- SQ_TAIL is written more than 256 entries ahead of SQ_HEAD, that is
  ``(tail - head) mod 512 > 256``, or equal to SQ_HEAD while a descriptor
  read is in flight (`Job flow`_),
- CQ_HEAD is written ahead of CQ_TAIL, that is ``(tail - head) mod 512 >
  256``, or with ``(SQ_HEAD + f - head) mod 512 > 256``, where f is 1
  while a descriptor read is in flight and 0 otherwise,
- PIVOT_THRESHOLD is not a positive normal binary32 number,
- STALL_RATIO is not a binary32 number from +0 to 1.0 or -0
  (positive subnormals are legal),
- LOAD_CTRL has START and ABORT together, or START while LOAD_BUSY is
  set.

Ring pointers count modulo 512. The ring index of an entry is the
pointer's low 8 bits, and bit 8 tells the laps apart.

Interrupt
---------

IRQ_STATUS bits are set by hardware and cleared by writing one to them:

- COMPLETION in the cycle CQ_TAIL moves, for every completion, also one
  whose entry write failed,
- ERROR for every fault that enters the error log or is counted as lost
  there,
- LOAD_DONE for every load end, in the cycle after LOAD_STATUS first
  shows the end, and for every START refused with BAD_SHAPE.

``irq_o`` is a registered copy of ``|(IRQ_STATUS & IRQ_ENABLE)``. It
rises in the cycle after a bit and its enable are both set, and falls in
the cycle after the last such bit is cleared or disabled.

Memory layouts
--------------

Every address in memory is a byte address below 2^48, and every
multi-byte field is little-endian.

Submission descriptor
~~~~~~~~~~~~~~~~~~~~~

Entry i of the submission ring is at SQ_BASE + 64 * i. The engine reads it
as one burst of four beats.

=======  ======  ==========================================================
offset   bits    field
=======  ======  ==========================================================
0x00     31:0    tag, returned in the completion
0x04     15:0    M, measurements
0x04     31:16   N, atoms
0x08     7:0     K, largest support
0x08     8       slot
0x08     31:9    reserved, must be zero
0x0C     31:0    dictionary ID the job expects in the slot
0x10     63:0    pilot address, 16-byte aligned, below 2^48
0x18     63:0    result address, 16-byte aligned, below 2^48
0x20     31:0    energy threshold, binary32
0x24     all     reserved up to 0x3F, ignored
=======  ======  ==========================================================

Pilots
~~~~~~

Pilots are M words of 32 bits at the pilot address, I in bits 15:0 and Q
in bits 31:16, 16-bit two's complement (Q1.15). The engine reads
``ceil(M / 4)`` beats and ignores the bytes past the M-th word.

Dictionary image
~~~~~~~~~~~~~~~~

A dictionary of M rows and N atoms is stored column-major at the load
source, entry (m, n) at source + 4 * (n * M + m), I in bits 15:0 and Q in
bits 31:16, 16-bit two's complement (Q1.15). Columns must have unit
norm, which the engine does not check. A dictionary with columns of
another norm is a host error. The engine still runs every job on it as
``numerics.rst`` defines, and each job completes with that result and
never hangs, but the bounds stated there for unit-norm columns do not
hold. A load reads ``ceil(M * N / 4)``
beats and ignores the bytes past the (M * N)-th word. LOAD_CRC must hold
zlib's CRC-32 of the image's M * N * 4 bytes in address order.

Result buffer
~~~~~~~~~~~~~

A job that runs to its end on the array writes its result buffer at the
result address. The buffer holds one header beat and one beat per support
entry, so 16 * (S + 1) bytes for support size S.

======  =======  ==============================================================
beat    bits     field
======  =======  ==============================================================
0       31:0     tag
0       39:32    status
0       43:40    stop reason
0       55:48    support size S
0       63:56    iteration count
0       95:64    final residual energy, binary32
0       103:96   rejection count
1+k     31:0     atom index of support entry k, in selection order
1+k     63:32    coefficient real part, binary32
1+k     95:64    coefficient imaginary part, binary32
======  =======  ==============================================================

Unlisted bits are zero. The engine writes nothing past beat S. Which jobs
write the buffer, and what it holds after a fault, is given in
`Completion contents`_.

Completion entry
~~~~~~~~~~~~~~~~

Completion i is written at CQ_BASE + 16 * i as one beat.

=======  ======  ==========================================================
bits     width   field
=======  ======  ==========================================================
31:0     32      tag
63:32    32      sequence number
79:72    8       status
83:80    4       stop reason
95       1       phase
103:96   8       ring index
111:104  8       support size
119:112  8       iteration count
127:120  8       rejection count
=======  ======  ==========================================================

Unlisted bits are zero. The sequence number is 1 for the first completion
after reset and rises by one for every completion, as CQ_SEQUENCE shows.
The phase is 1 on the first lap of the ring and flips on every lap. The
host clears the completion ring to zero before it sets CTRL.ENABLE after
a reset, and takes an entry as new only when its sequence number is the
one it expects, because a failed completion write leaves an older entry
in place.

Job flow
--------

- With CTRL.ENABLE set, the engine fetches descriptors from SQ_HEAD up to
  SQ_TAIL, and SQ_HEAD moves when a descriptor read has ended. A
  descriptor read is in flight from its issue (`AXI4 use`_) until SQ_HEAD
  moves past its entry, and one is issued only while
  ``(SQ_TAIL - SQ_HEAD) mod 512`` is 1 to 256.
  Clearing ENABLE stops further fetches, and jobs already fetched run to
  their completions.
- A descriptor is consumed only while ``(SQ_HEAD - CQ_HEAD) mod 512`` is
  below 256, so that its completion entry is reserved, and while fewer
  than eight consumed jobs lack a completion.
- The engine prefetches the next descriptor and its pilots while a job
  runs, so at most two jobs are admitted at once, one on the array and one
  prefetched.
- Jobs start and complete in ring order. A job's result-buffer writes all
  have their B responses before its completion entry is written, and the
  completion entry's B response comes before CQ_TAIL and CQ_SEQUENCE move.
- Reads of different clients, and the result and completion writes of
  different jobs, are otherwise free in order on AXI.

Descriptor checks run after the descriptor has arrived, in this order,
the first failing one deciding:

1. DESC_INVALID: M outside 1 to M_MAX, N outside 1 to N_MAX, M * N above
   131,072, K outside 1 to K_MAX, K above M or above N, a reserved bit of
   word 0x08 set, a pilot or result address not 16-byte aligned or at or
   above 2^48, or a threshold that is NaN, infinite or below zero. The
   thresholds -0 and subnormal numbers are legal.
2. DICT_NOT_READY: the slot is not VALID.
3. DICT_MISMATCH: M, N or the dictionary ID differ from the slot's.

A job that passes its checks reads its pilots and then runs on the
array. The arithmetic, the stop tests and the counts are defined in
``numerics.rst``.

AXI4 use
--------

- Every burst is INCR with 16-byte beats (AxSIZE 4), at most 64 beats,
  and never crosses a 4 KiB boundary. AxCACHE is 0011, and AxPROT,
  AxLOCK and AxQOS are zero. Write strobes are all ones.
- At most 8 read bursts are outstanding, of which at most 2 are
  dictionary-load bursts. The engine accepts read data interleaved between
  IDs.
- At most 4 write bursts are outstanding, and the W beats of a burst
  follow its AW handshake.
- RREADY and BREADY are high whenever the engine is out of reset.
- IDs are 0 for descriptor reads and all writes, 1 for pilot reads and 2
  for dictionary-load reads.
- EXOKAY counts as OKAY. SLVERR and DECERR are both errors of the transfer
  that got them, and neither the status nor the log tells them apart. A
  transfer is one whole request of the engine (a descriptor read, a job's
  pilot read, a job's result-buffer write, a completion-entry write, or a
  whole dictionary load), however many bursts and beats it is split into.
  A transfer with several errored beats or bursts is one error, found
  when its last response has arrived.
- A job's read (a descriptor or pilot read) is issued when the engine
  starts it, at most 4 cycles before its ARVALID rises while the AR
  channel is idle, and a read issued before a kill or before CTRL.ENABLE
  clears still goes out.

Statuses and stop reasons
-------------------------

======  ====================  ===============================================
code    status                meaning
======  ====================  ===============================================
0x00    OK                    the job ran, see the stop reason
0x01    DESC_INVALID          a descriptor field failed its check
0x02    DICT_NOT_READY        the slot was not VALID
0x03    DICT_MISMATCH         M, N or dictionary ID differ from the slot's
0x04    DESC_READ_ERR         the descriptor read got SLVERR or DECERR
0x05    PILOT_READ_ERR        the pilot read got SLVERR or DECERR
0x06    RESULT_WRITE_ERR      a result-buffer write got SLVERR or DECERR
0x07    ECC_UNCORRECTABLE     the job read a double-bit error, in the
                              dictionary, its working memories or the R
                              store during its back substitution
0x08    WATCHDOG              the job's watchdog expired
0x09    ABORTED               the job was aborted
======  ====================  ===============================================

======  ===============  ===================================================
code    stop reason      meaning
======  ===============  ===================================================
0       NONE             the job did not run to a stop test
1       K_REACHED        the support reached K
2       ENERGY           the residual energy fell to the threshold
3       STALLED          the energy fell by less than the stall ratio, or
                         rose
4       PIVOT_LIMIT      rejections passed the limit, or every atom masked
======  ===============  ===================================================

A completion carries one status, the first fault found. Later faults of
the same job go to the error log only.

Completion contents
~~~~~~~~~~~~~~~~~~~

What a job writes depends on how far it got:

==================================  ============================  ====================================
outcome                             completion entry              result buffer
==================================  ============================  ====================================
OK                                  tag, stop reason and counts   written in full
                                    of the job
ECC_UNCORRECTABLE                   tag, stop reason and counts   written with S + 1 beats, only the
                                    undefined                     tag and status are defined
RESULT_WRITE_ERR                    as OK                         written in full, with OK in the
                                                                  header status
DESC_INVALID, DICT_NOT_READY,       tag, stop NONE, counts 0      not written
DICT_MISMATCH, PILOT_READ_ERR
DESC_READ_ERR                       tag 0, stop NONE, counts 0    not written
ABORTED or WATCHDOG before the      tag, stop NONE, counts 0      not written
job's result was final
ECC_UNCORRECTABLE of a job killed   tag, stop NONE, counts 0      not written
after the error
WATCHDOG during the result write    as OK                         written in full, header status OK or
                                                                  WATCHDOG
==================================  ============================  ====================================

"Counts" are the support size, the iteration count and the rejection
count. A job whose descriptor read failed carries tag 0 whatever its
status.

Dictionary loads
----------------

The host writes LOAD_SRC, LOAD_SHAPE, LOAD_DICT_ID and LOAD_CRC, then
LOAD_CTRL with START and the slot. The engine copies the load registers
at the START write, so later writes to them do not change a running load.
A START is refused with BAD_SHAPE when M is outside 1 to M_MAX, N is
outside 1 to N_MAX, or M * N is above 131,072, and then no slot changes.
The refusal is complete in the first cycle after the START write. From
that cycle on, LOAD_STATUS reads BAD_SHAPE with the START's slot,
IRQ_STATUS.LOAD_DONE is set and STATUS.LOAD_BUSY is clear, so the
transfer right after the START already sees all three.

An accepted START moves the slot to LOADING, and SLOTn_STATE,
SLOTn_SHAPE and SLOTn_DICT_ID show the new load from the second cycle
after the START write. A read in the transfer right after the START can
therefore still show the slot as it was, while LOAD_STATUS already reads
BUSY. Only one load runs at a time, and the other slot is never touched.

Jobs that passed their check on the slot before the START finish on the
old contents, and the load's first bank write waits until they have
completed. Jobs checked from the START on complete with DICT_NOT_READY.

=====  ==========  ===============================================
code   slot state  meaning
=====  ==========  ===============================================
0      EMPTY       no dictionary, after reset or an aborted load
1      LOADING     a load into the slot is running
2      VALID       the slot holds the dictionary of its last load
3      FAILED      the last load ended with an error
=====  ==========  ===============================================

SLOTn_SHAPE and SLOTn_DICT_ID hold the shape and dictionary ID of the
last accepted START into the slot, in every slot state, and read zero
until the first one after reset. A FAILED slot, and a slot left EMPTY by
an aborted load, therefore show the load that failed or was aborted. A
refused START changes neither. Only VALID means that the slot holds that
dictionary, and jobs are checked against these registers only then.

======  ===============  ===================================================
code    load status      meaning
======  ===============  ===================================================
0       IDLE             no load since reset
1       BUSY             a load is running
2       OK               the slot is VALID with the new dictionary
3       CRC_ERROR        the CRC differed, the slot is FAILED
4       READ_ERROR       a load read got SLVERR or DECERR, or a load beat
                         had a double-bit error in the load buffer, the
                         slot is FAILED
5       ABORTED          the load was aborted, the slot is EMPTY
6       BAD_SHAPE        the START was refused, no slot changed
======  ===============  ===================================================

LOAD_STATUS reads BUSY (or BAD_SHAPE) from the first cycle after the START
write. Its bit 8 names the slot of the last START that did not get
PSLVERR, so a START refused with BAD_SHAPE also sets it. A LOAD_CTRL write
that gets PSLVERR leaves the register as it was, and an ABORT changes only
the status, when its load ends. An ABORT while a load runs ends it
ABORTED, and an ABORT without a running load has no effect. An aborted or
failed load still issues every read of its image and drops the beats, and
it ends only after its last read response. When several end conditions
meet, ABORTED comes before READ_ERROR, which comes before CRC_ERROR.

The scrubber reads one row of every bank per step, every SCRUB_INTERVAL
cycles, over the loaded rows of each VALID slot. It writes a corrected
word back and leaves a double-bit word as it is, so that word is reported
again on the next pass. Each double-bit word is read once per pass. A
scrub read that returns several double-bit words gives one log entry,
which names the lowest of their banks.

SCRUB_INTERVAL runs from the start of one step to the start of the next,
and a step never starts before the one ahead of it has ended. A step
without a write-back takes 7 cycles when the banks are free, so an
interval below 7 scrubs every 7 cycles. Datapath reads and load writes
delay a step, and so does the write-back of a corrected word.

Faults
------

Watchdog and abort
~~~~~~~~~~~~~~~~~~

A job's watchdog counts the cycles from the first cycle in which the
array is free for it until the last B response of its result write. The
array is free for the oldest job it has not yet accepted whenever the
sequencer can take a job, whether or not that job's descriptor and pilots
have arrived, so a job held up by a slow read is caught. The count pauses
while the job waits only for an earlier job (for the LS unit, for a free
result set, or for its turn to write its result). When the count reaches
or passes WATCHDOG_LIMIT the job is killed with status WATCHDOG. A change
of WATCHDOG_LIMIT applies to the running count. A kill stops the job's
count.

An ABORT write names a ring index. It kills the job with that index with
status ABORTED if the job is live, that is, its descriptor read has been
issued (`AXI4 use`_) and its datapath result is not yet final (its back
substitution has not finished). Otherwise the write is ignored, counted
in CNT_ABORTS_IGNORED and not logged, and the job completes with its own
status. A job that is already killed or already failed is not live.

A killed job stops its own datapath work and issues no further read,
waits for its outstanding AXI responses, and completes in ring order. A
killed job that had not reached the array frees its prefetch place and
the pilot buffer only once its last read response has arrived.

Admission is not seen at the ports, so the bound on it is stated as the
next read. After a job fails (AXI error, watchdog expiry or abort), the
engine issues the next job read within 2,000 cycles of the later of the
abort write and the failed job's last outstanding response, when such a
read is due. The next job read is the descriptor read of the next
unfetched entry, or the pilot read of the next job whose descriptor was
read earlier. An interconnect that never answers is outside this bound,
and only reset recovers from it.

Error log
~~~~~~~~~

Every fault enters the error log, which holds 16 entries. An entry that
finds the log full is dropped and counted as lost. An entry holds a code,
the ring index, a kind, a source, and two words of detail. For a job
entry the code is the job's status code of that fault, ENTRY1 is the tag
that the job's completion carries and the ring index is the job's. For a
dictionary entry the code is the load status (0x07 for a scrubber
finding), ENTRY1 is the dictionary ID and the ring index is zero.

======  ==================  ==========  ===============================================
source  name                kind        fault
======  ==================  ==========  ===============================================
0x01    DESC_CHECK          job         DESC_INVALID, DICT_NOT_READY or DICT_MISMATCH
0x02    DESC_READ           job         SLVERR or DECERR on a descriptor read
0x03    PILOT_READ          job         SLVERR or DECERR on a pilot read
0x04    RESULT_WRITE        job         SLVERR or DECERR on a result-buffer write
0x05    COMPLETION_WRITE    job         SLVERR or DECERR on a completion-entry write,
                                        code is the status the entry carried
0x06    DICT_ECC            job         double-bit error in a dictionary bank read
0x07    QSTORE_ECC          job         double-bit error in a Q store read
0x08    PILOT_ECC           job         double-bit error in a pilot buffer read
0x09    RSTORE_ECC          job         double-bit error in an R store read during
                                        the job's back substitution
0x0A    LOADBUF_ECC         dictionary  double-bit error in the DMA load buffer,
                                        code 0x04, ENTRY2 [0] the slot
0x0B    LOAD_CRC            dictionary  CRC-32 mismatch at the end of a load,
                                        ENTRY2 [0] the slot
0x0C    LOAD_READ           dictionary  SLVERR or DECERR on a load read,
                                        ENTRY2 [0] the slot
0x0D    LOAD_ABORT          dictionary  load aborted through LOAD_CTRL,
                                        ENTRY2 [0] the slot
0x0E    LOAD_SHAPE          dictionary  START refused with BAD_SHAPE,
                                        ENTRY2 [0] the slot
0x0F    SCRUBBER            dictionary  double-bit error found by the scrubber,
                                        ENTRY2 the slot, bank and bank address
0x10    WATCHDOG            job         the job's watchdog expired
0x11    ABORT               job         an ABORT write killed the job
======  ==================  ==========  ===============================================

ENTRY2 is zero where the table gives no detail. A job that meets a
second fault (for example a result-write error after a watchdog expiry
during the write, or a descriptor read error after an abort) logs one
entry per fault in the order they were found, and only the first decides
the status. A job's entries are pushed in ring order when its completion
is started, and the faults found while its result and completion entry
are written follow, the completion-write entry last.

Dictionary entries and R store entries are pushed when they are found.
They wait one deep per source behind the job entries, and one that finds
its place still taken is counted as lost. An R store entry can therefore
come before the entry of an earlier fault of the same job, and the job's
completion does not log that fault again. A double-bit error in the load
buffer is logged once, as LOADBUF_ECC, and the load's READ_ERROR end adds
no entry of its own.

ECC
~~~

Every memory with SECDED reports its findings: the dictionary banks, the
Q store, the pilot buffer, the R store, the DMA load buffer and the
scrubber's reads. Single-bit errors are corrected, and the job's output
stays bit-identical.

- CNT_ECC_CORRECTED counts one for every read of a RAM row in which at
  least one word was corrected, so a faulty word counts again each time it
  is read. A scrubber correction counts when its word is written back.
- CNT_ECC_FATAL counts one for every row read with a double-bit error.
- A double-bit error read by a job makes it complete ECC_UNCORRECTABLE at
  the end of its current datapath phase, also when a stop test fires in
  the same iteration, unless an earlier fault already decided its status.
- A double-bit error in the load buffer ends the load READ_ERROR, which is
  then not counted in CNT_AXI_ERRORS.

Counters
~~~~~~~~

- CNT_JOBS counts completions, including those whose entry write failed,
  and CNT_JOB_ERRORS those of them with a status other than OK.
- CNT_AXI_ERRORS counts errored transfers of every kind, jobs' and loads'.
  A load whose reads fail counts here also when it is aborted before or
  after the error arrives. Such a load ends ABORTED and logs only its
  LOAD_ABORT entry.
- CNT_WATCHDOG, CNT_ABORTS and CNT_ABORTS_IGNORED count expiries and
  ABORT writes as stated under `Watchdog and abort`_.
- CNT_PIVOT_REJECTS adds each job's rejection count, saturated at 255,
  when the job leaves the datapath, and a killed job's count up to its
  kill.
- CNT_LOAD_FAILS counts loads that ended other than OK, BAD_SHAPE
  included.
- CNT_COMPLETION_ERR counts completion-entry writes that got SLVERR or
  DECERR. Such a write is logged with the ring index, tag and status,
  and CQ_TAIL still moves.

Where two requests meet
-----------------------

- A W1C write and a hardware set of the same IRQ_STATUS bit in one cycle
  leave the bit set.
- A doorbell written in the cycle the fetcher compares head and tail is
  seen one cycle later. No entry is lost or fetched twice.
- An SQ_TAIL or CQ_HEAD write is checked in its setup cycle, where a
  descriptor read issued in that cycle counts as in flight, and no
  descriptor read is issued in its access cycle.
- A CQ_HEAD write frees completion space from the next cycle on.
- An ERRLOG_POP in the cycle an entry meets a full log does not make room
  for it, and the entry is lost.
- An ABORT and a watchdog expiry of the same job in one cycle end it
  ABORTED. An ABORT in the cycle a read error retires the job is ignored.
- A load START and a descriptor check in the same cycle are ordered load
  first, so the check sees the slot LOADING. A START that is refused, with
  BAD_SHAPE or as an illegal write while a load runs, is no load start, so
  a check in its cycle sees both slots as they were.
- A load ABORT that takes effect in the cycle in which LOAD_STATUS first
  shows the end of the load has no effect, and the load keeps its own
  status. One that takes effect a cycle earlier ends the load ABORTED.
- When a double-bit error in the R store comes before a kill of the same
  job, or in the same cycle, the job completes ECC_UNCORRECTABLE. When
  the kill comes first, the job completes with the kill's status and the
  error is only logged.
- A kill of a job in back substitution whose datapath work already ended
  ECC_UNCORRECTABLE leaves that status, and the kill is logged after the
  error.
