=====================================
Wigtonix-DSA Instance Interface
=====================================

.. sectnum::

Design
======

The wgx_dsa instance is a read-channel signal analyzer for one reader of a
multi-reader head. It takes eight signed 8-bit ADC samples per cycle of a
480 MHz clock (3.84 GS/s), recovers bit timing for channel rates from 1.92 to
3.6 Gb/s, equalizes to a 4-tap partial-response target, detects bits with a
block Viterbi detector and checks them against a known pattern. The host
drives it through a command queue on an AXI4-Lite subordinate, and results
are written to memory through an AXI4 write manager.

The sample path never stalls. Every stage adds a fixed latency and keeps the
valid pattern of its input. Backpressure exists only at the AXI4 write
manager and is absorbed in the DMA buffers.

The block diagram below shows the units and the streams between them.

::

  i_sample ──► frontend ──► timing ──► repack ──► equalizer ──► detector ──► sync ──► checker ──► stats
                             ▲  ▲                  │  │  ▲                               │          │
                             │  └──── y blocks ────┘  │  └────── reference bits ─────────┘          │
                             └── quarter ── averager ◄┘ aligned x, y, offset stream                 │
                                   capture (eight probes), stream, histogram                        │
  AXI4-Lite ──► csr ──► cmd_queue ──► cmd_ctrl (four engines, gate context, records) ◄─ counters ───┘
                                          │
  AXI4 write ◄── dma ◄── records, averager, capture, stream and histogram data

Ports
=====

Every port is synchronous to i_clk. The table lists the ports of wgx_dsa.

============================ ===== ====== ==================================================
Port                         Dir   Width  Description
============================ ===== ====== ==================================================
i_clk                        in    1      Clock, 480 MHz
i_rst_n                      in    1      Synchronous reset, active low
i_sample_valid               in    1      The eight lanes of i_sample hold samples
i_sample                     in    8 x 8  Signed ADC samples, lane 0 (bits 7:0) earliest
i_read_gate                  in    1      Read gate from the servo
i_index                      in    1      Index pulse from the servo, one cycle or longer
i_axil_aw*                   in    12     AXI4-Lite write address (awvalid, awready, awaddr, awprot)
i_axil_w*                    in    32     AXI4-Lite write data (wvalid, wready, wdata, wstrb)
o_axil_b*                    out   2      AXI4-Lite write response (bvalid, bready, bresp)
i_axil_ar*                   in    12     AXI4-Lite read address (arvalid, arready, araddr, arprot)
o_axil_r*                    out   32     AXI4-Lite read data (rvalid, rready, rdata, rresp)
o_axi_aw*                    out   40     AXI4 write address (awvalid, awready, awaddr, awlen, awsize,
                                          awburst, awcache, awprot)
o_axi_w*                     out   128    AXI4 write data (wvalid, wready, wdata, wstrb, wlast)
i_axi_b*                     in    2      AXI4 write response (bvalid, bready, bresp)
o_irq                        out   1      Interrupt, level, active high
============================ ===== ====== ==================================================

The AXI4 manager has no ID signals, because it uses one ID. It issues write
bursts only, and has no read channels. Its fixed signals are listed below.

============ ============ ===========================================
Signal       Value        Meaning
============ ============ ===========================================
awsize       3'b100       16 bytes a beat
awburst      2'b01        INCR
awcache      4'b0011      Normal, non-cacheable, bufferable
awprot       3'b000       Data, secure, unprivileged
wstrb        all ones     Every beat is written whole
============ ============ ===========================================

The AXI4-Lite subordinate ignores awprot, arprot and wstrb. Every write
writes the whole register.

Reset
=====

The instance has one clock domain and one reset. i_rst_n is registered once at
the port, so every control register takes its reset value at the second edge
that samples i_rst_n low, at each edge after it while i_rst_n stays low, and
at the first edge that samples it high again. A reset must therefore hold
i_rst_n low for at least two cycles. The handshake outputs and o_irq are
gated by i_rst_n itself, so they are low in every cycle in which i_rst_n is
low. The host keeps its own valid signals low in reset, as AXI requires.
i_rst_n is the ARESETn of both AXI ports, so the interconnect ports attached
to them must be reset with it. The table gives what the ports and the state
show in reset.

======================= ==================================================
Port or state           In reset
======================= ==================================================
o_axil_awready, wready,  Low. No AXI4-Lite transfer is accepted.
arready
o_axil_bvalid, rvalid   Low
o_axi_awvalid, wvalid   Low. A burst in flight is abandoned.
o_axi_bready            Low
o_irq                   Low
Command queue           Empty
Commands                None active, none armed. No record is written for
                        a command that reset ended.
Setup registers         Shadow and committed copies take the reset values
                        of section 5
RING_WR, RING_RD        Zero
Counters                Zero
User pattern memory     Not reset. It keeps its contents.
======================= ==================================================

In the first cycle after i_rst_n is sampled high the subordinate accepts a
transfer in the usual way, and the sample path accepts samples. A gate that
was open during reset is ignored until i_read_gate has been seen low, and the
first gate after that is not delayed by the spacing rule of section Setup
Commit and Gate Context.

Host Interface
==============

The AXI4-Lite subordinate accepts one write and one read at a time. A write
needs both the AW and the W handshake. They may arrive in either order or in
the same cycle. The B response follows at least one cycle after both. A read
response follows at least one cycle after the AR handshake. A write and a read
can be in progress together. Where they meet on one register, the write takes
effect in the cycle of its last handshake, and the read returns the value held
in the cycle of its AR handshake. A change in cycle c is seen by a read whose
AR handshake is in cycle c + 1 or later. A push or an abort takes effect one
cycle later, as section 7.2 describes.

An access to an address that no register occupies is answered with SLVERR,
and a read of it returns zero. A write to a read-only register is answered
with SLVERR and changes nothing.

Register Map
============

Registers are 32 bits wide, at byte addresses. Bits not listed read as zero
and are ignored on write. The table gives the map.

======== ================ ====== =============== ===========================================
Offset   Name             Access Reset           Description
======== ================ ====== =============== ===========================================
0x000    ID               RO     0x57475844      Block identifier
0x004    VERSION          RO     0x00010001      Release, major in bits 31:16 and minor in 15:0
0x008    CONTROL          RW     0               Bit 0 SETUP_COMMIT
0x00C    STATUS           RO     see below       Engine and queue state
0x010    IRQ_STATUS       W1C    0               Sticky interrupt causes
0x014    IRQ_ENABLE       RW     0               Interrupt enables, same bits
0x018    CHANNEL_ID       RW     0               Bits 1:0, the channel this instance answers
0x01C    DET_LATENCY      RO     256             Detector latency D in cycles
0x020    QUEUE_WORD0..7   WO     0               Descriptor staging words 0 to 7
0x040    QUEUE_STATUS     RO     0x200           Queue fill level
0x100    FE_DC            RW     0x00000C01      DC offset loop
0x104    FE_GAIN          RW     0x00000100      Front-end initial gain
0x108    FE_AGC           RW     0x00C80801      Gain loop
0x10C    FE_AGC_LEN       RW     0x00000100      Gain loop length
0x110    FE_ASYM          RW     0               Asymmetry coefficient
0x114    TR_STEP          RW     0x20000000      NCO step
0x118    TR_GAIN          RW     0x10060E06      Loop gains
0x11C    TR_ACQ           RW     0x00010100      Acquisition length, zero-phase start enable
0x120    TR_FIT           RW     0x00F00008      Zero-phase start fit span
0x124    TR_OFFSET        RW     0               Offset stream phase
0x128    TR_GEAR          RW     0x00000400      End of the low-SNR gear
0x130    EQ_TAP0..9       RW     see below       Equalizer taps, one a word
0x158    EQ_CTRL          RW     0x00000D04      Main tap, step, freeze
0x15C    TARGET_GAIN      RW     64              Gain of the PR4 and EPR4 targets
0x160    TARGET_TAP0..3   RW     64,64,-64,-64   Custom target, one tap a word
0x170    SYNC_MARK        RW     0x1ACFFC1D      Sync mark, bit 31 first on the media
0x174    SYNC_CTRL        RW     3               Bits 4:0 mismatch tolerance
0x178    SYNC_WINDOW      RW     0x08000000      Search window
0x180    CHK_VERIFY       RW     64              Bits 15:0 verification length
0x184    CHK_SLIP         RW     0x00400400      Loss-of-lock window and threshold
0x188    CHK_LIMITS       RW     0x00040404      Failure runs
0x18C    CHK_LOCK_BITS    RW     100000          Data bits without lock before LOCK_FAIL
0x190    EVENT_GAP        RW     4               Bits 4:0 correct bits that end an event
0x194    USER_LEN         RW     4096            Bits 12:0 user pattern length in bits
0x198    DEFAULTS         RW     0x00000013      Pattern, target, adaptation and detector
                                                 mode of gates without a measure or average
0x19C    NP_TAPS          RW     0               Noise predictor taps
0x1A0    NP_CTRL          RW     0x00000800      Noise predictor adaptation
0x200    DMA windows      RW     0               Five windows of 16 bytes each
0x250    RING_WR          RO     0               Records written
0x254    RING_RD          RW     0               Records consumed by the host
0x300    Counters         RO     0               27 counters of 48 bits, 8 bytes each
0x800    USER_PATTERN     WO     not reset       128 words, 4,096 pattern bits
======== ================ ====== =============== ===========================================

Control, Status and Interrupts
------------------------------

CONTROL bit 0 (SETUP_COMMIT) is set by writing one. Writing zero has no
effect. The bit is cleared by the commit of section 6.

The STATUS fields are listed below.

====== ================= ==================================================
Bits   Field             Meaning
====== ================= ==================================================
0      PRIMARY_BUSY      A measure or average is armed or active
1      CAPTURE_BUSY      A scope command is armed or active
2      STREAM_BUSY       A stream command is armed or active
3      HISTO_BUSY        A histogram command is armed or active
4      GATE              The instance's gate, which every unit sees
6      RECORD_WAIT       A record waits for space in the record ring
7      SETUP_COMMIT      Same as CONTROL bit 0
====== ================= ==================================================

A busy bit stays set until the record of its command has been handed to the
record writer.

IRQ_STATUS and IRQ_ENABLE share the bit layout below. A cause bit is set by
its event and cleared by writing one to it. If an event and a clearing write
meet in one cycle, the bit stays set. o_irq is high while any bit of
IRQ_STATUS AND IRQ_ENABLE is set, one cycle after the bit changes.

====== ================= ==================================================
Bit    Cause             Set when
====== ================= ==================================================
0      RECORD            RING_WR advances
1      QUEUE_OVERFLOW    A push to a full queue, or an abort while four are
                         counted, is refused
2      DESC_ERROR        A descriptor is retired with DESC_ERROR
3      BUS_ERROR         A write response is SLVERR or DECERR
4      TRUNCATED         A stream reaches the end of its region
5      OVERRUN           A stream loses data because its buffer is full
====== ================= ==================================================

QUEUE_STATUS holds the number of queued descriptors in bits 4:0, FULL in bit
8 and EMPTY in bit 9.

Setup Registers
---------------

Every setup register has a shadow copy, which the host writes and reads, and
a committed copy, which the sample path uses. Section 6 gives the commit rule.
A write to a setup register while SETUP_COMMIT is set is refused with SLVERR
and changes nothing, so a setup can never be taken half old and half new.
Signed fields are two's complement. The fields are listed below.

============= ======= ================ =====================================================
Register      Bits    Field            Meaning
============= ======= ================ =====================================================
FE_DC         0       dc_enable        DC offset loop runs
FE_DC         12:8    dc_shift         Loop gain is 2^-dc_shift
FE_GAIN       11:0    fe_gain          Gain at gate start, 256 is 1.0 (8-bit input to 10-bit
                                       output scale, so 1.0 multiplies the input by 4)
FE_AGC        0       agc_enable       Gain loop runs on the preamble
FE_AGC        12:8    agc_shift        Gain loop step is 2^-agc_shift
FE_AGC        25:16   agc_target       Mean absolute front-end output on the preamble
FE_AGC_LEN    15:0    agc_cycles       Cycles from gate start during which the gain loop runs
FE_ASYM       9:0     asym             Signed coefficient a of x + a*x^2, 512 is 1.0 at full scale
TR_STEP       31:0    nco_step         T in input sample periods, unsigned, 28 fraction bits
TR_GAIN       4:0     kp_acq           Proportional gain 2^-kp_acq during acquisition
TR_GAIN       12:8    ki_acq           Integral gain 2^-ki_acq during acquisition
TR_GAIN       20:16   kp_trk           Proportional gain during tracking
TR_GAIN       28:24   ki_trk           Integral gain during tracking
TR_ACQ        15:0    acq_len          T-samples from gate start with acquisition gains
TR_ACQ        16      zps_enable       Zero-phase start runs at gate start
TR_FIT        11:0    fit_start        First fit window starts this many T-samples after
                                       gate start
TR_FIT        25:16   fit_len          T-samples covered by the fit, in windows of 16
TR_OFFSET     15:0    phase_offset     Signed offset stream phase, 65,536 is one T
TR_OFFSET     17:16   offset_quarter   Offset stream at offset_quarter * T/4 when no average
                                       command sets it
TR_GEAR       15:0    gear_end         T-sample from gate start at which the low-SNR gear ends
EQ_TAPi       9:0     eq_taps[i]       Signed tap, 256 is 1.0. Reset 256 for tap 4, else 0
EQ_CTRL       3:0     main_tap         Tap held fixed by LMS, 0 to 9
EQ_CTRL       12:8    mu_shift         LMS step is 2^-mu_shift of one tap unit
EQ_CTRL       16      eq_freeze        Taps do not adapt
TARGET_GAIN   9:0     target_gain      Unsigned gain g of the PR4 and EPR4 targets, 0 to 1,023
TARGET_TAPi   9:0     custom_target    Signed custom target tap, -512 to 511
SYNC_MARK     31:0    sync_mark        Mark, bit 31 is the first bit on the media
SYNC_CTRL     4:0     sync_tolerance   Most mismatching bits accepted
SYNC_WINDOW   15:0    sync_start       First bit index at which the mark may begin
SYNC_WINDOW   31:16   sync_length      Number of bit indices searched
CHK_VERIFY    15:0    verify_len       Consecutive correct predictions that declare lock
CHK_SLIP      15:0    slip_window      Checked bits per loss-of-lock window
CHK_SLIP      31:16   slip_threshold   Errors a window may hold without loss of lock
CHK_LIMITS    7:0     sync_fail        Consecutive gates without a mark that end a command
CHK_LIMITS    15:8    lock_fail        Consecutive gates without lock that end a command
CHK_LIMITS    23:16   no_progress      Consecutive useless gates that end an average
CHK_LOCK_BITS 31:0    lock_fail_bits   Data bits without lock that end a command
EVENT_GAP     4:0     event_gap        Correct checked bits that close an error event
USER_LEN      12:0    user_len         User pattern length, 1 to 4,096 bits
DEFAULTS      2:0     default_pattern  Pattern of gates that no measure or average owns
DEFAULTS      5:4     default_target   Target of those gates
DEFAULTS      8       default_eq_adapt LMS adapts in those gates
DEFAULTS      9       default_det_mode Detector mode of those gates, 0 ML, 1 NP
NP_TAPS       8:0     np_taps[0]       Signed predictor tap p1, 128 is 1.0
NP_TAPS       24:16   np_taps[1]       Signed predictor tap p2, 128 is 1.0
NP_CTRL       0       np_adapt         Predictor taps adapt in NP gates
NP_CTRL       1       np_freeze        Predictor taps do not adapt
NP_CTRL       12:8    np_mu_shift      Predictor step is 2^-np_mu_shift of one tap unit
============= ======= ================ =====================================================

nco_step must be at least 0x11111111 (3.6 Gb/s), with the readback at most
0.2 % faster. Faster steps are not supported.

DMA Windows and Record Ring
---------------------------

Each DMA client owns a window of memory. Window c occupies offsets 0x200 +
16c to 0x20C + 16c with the words below. A base is 256-byte aligned (bits 7:0
are ignored) and a size is a multiple of 256 bytes (bits 7:0 are ignored).
Bits 7:0 of BASE_LO and SIZE read as zero.

====== =========== =============================================
Word   Name        Meaning
====== =========== =============================================
+0x0   BASE_LO     Window base address, bits 31:0
+0x4   BASE_HI     Window base address, bits 39:32 in bits 7:0
+0x8   SIZE        Window size in bytes
+0xC   (none)      Unmapped
====== =========== =============================================

The client numbers are listed below.

====== ================ ===========================
c      Client           Written by
====== ================ ===========================
0      Stream           stream
1      Capture          scope
2      Histogram        histo
3      Averager         average
4      Record ring      every command
====== ================ ===========================

The windows and RING_RD are not shadowed. The host changes a window only
while no command that writes to it is armed or active.

The record ring holds N = SIZE / 256 records, and N must be a power of two.
Record number r is written at BASE + (r mod N) * 256. RING_WR counts the
records written and RING_RD the records the host has consumed. Both are
16-bit counters in bits 15:0 that wrap. The ring is full when RING_WR -
RING_RD (mod 2^16) equals N. The host writes RING_RD after it has read a
record. A record ring of SIZE zero is full.

Counters
--------

Counter i occupies offsets 0x300 + 8i (bits 31:0) and 0x304 + 8i (bits 47:32
in bits 15:0). The counters are listed below. Each is a 48-bit saturating
counter except SLIP_NET, which is signed and saturates at both ends. They are
cleared when a measure starts (section 7.3) and hold their values after it
ends.

==== ============ ==================================================
i    Name         Counts
==== ============ ==================================================
0    BITS         Data bits of measured gates
1    CHECKED      Bits compared with the reference while locked
2    ERRORS       Checked bits that differ from the reference
3    SLIPS        Relocks with a nonzero or unresolved slip
4    SLIP_NET     Sum of resolved slip sizes
5    SYNC_MISS    Measured gates without a mark in the window
6    LOCK_LOSS    Losses of lock
7    GATES        Measured gates
8    ENERGY       Sum of yhat^2 over checked bits
9    MSE          Sum of e^2 over checked bits
10+k EVENT_k+1    Error events of length k+1 (k = 0 to 14), 16 or more at k = 15
26   PRED_ERR     Sum of eps^2 over checked bits (section 8.4)
==== ============ ==================================================

Counters 0 to 25 form the counter block of every record. PRED_ERR is read
live here and reaches the record in the measure's result words.

A read of the low word returns bits 31:0 and captures bits 47:32 of the same
counter. A following read of that counter's high word returns the captured
bits, so the two reads form one value. A read of a high word without such a
preceding low-word read returns the live bits 47:32. The value read is the one
held in the cycle of the AR handshake, which includes every increment of
earlier cycles and none of that cycle.

User Pattern
------------

USER_PATTERN word w holds pattern bits 32w to 32w + 31, bit 32w in bit 0. The
first USER_LEN bits form the pattern. The memory is not shadowed. A write
while a primary command is armed or active is refused with SLVERR. Reads
return zero with OKAY.

Setup Commit and Gate Context
=============================

The committed setup changes only at a commit. A commit happens at the rising
edge of i_read_gate that starts the first gate of a command whose descriptor
has the commit_setup flag (word 0 bit 13), and only if SETUP_COMMIT is set at
that edge. The commit copies every shadow register to its committed copy and
clears SETUP_COMMIT in the same cycle. A gate rise that starts no command, or
starts a command without the flag, commits nothing. The running command keeps
its setup, so the setup of a queued command never leaks into it.

The host therefore writes the setup of command B, sets SETUP_COMMIT and pushes
B with commit_setup set. Command A runs on with the old committed setup, and B
starts with the new one. Setup writes are refused until the commit has
happened.

On every rising edge of i_read_gate the dispatcher forms the gate context from
the committed setup (after a commit in that edge) and the parameters of the
command that owns the gate. If g is the first cycle in which i_read_gate is
sampled high, the context of the gate is presented from cycle g + 2 and stays
unchanged until cycle g' + 2 of the next gate. The front end and timing unit
use it from their own first sample of the gate. The repacker, equalizer and
detector copy the fields they need when the block marked first of that gate
reaches them.

A gate and the gap after it can be shorter than the path from the front end
to the detector output, so the context of the next gate, and the setup it
commits, can be presented before the first block of a gate leaves the
detector. The dispatcher therefore keeps part of each gate's context from the
first sample of the gate at the front end until its first block leaves the
detector. That part holds the command fields (the measure, average and
cmd_first flags, engine ownership, pattern, target, eq_adapt, det_mode and
bits limit) and the setup fields that the units behind the detector read. Up
to eight gates are held.

Every unit sees the instance's gate, which keeps gates at least 8 cycles
apart and their rises at least 40 cycles apart. It rises in cycle c when
i_read_gate is high in c, it was low in cycles c - 8 to c - 1, and its
previous rise was in cycle c - 40 or earlier, or there was none since reset.
It falls in the first cycle in which i_read_gate is low. A rise of
i_read_gate that comes earlier starts the gate in the first cycle in which
both conditions hold, if i_read_gate is still high then. The samples before
that cycle belong to no gate, and a pulse that ends before it is no gate.
Gates that keep this spacing at every rate in range are decided as if they
were far apart. The sync unit, checker, statistics, averager, stream unit and capture
unit, and the histogram unit on the error source, see the kept fields of the
gate whose first block left the detector last, and copy what they need when
the block marked first reaches them. Every unit behind the detector thus
works with the setup that was committed when its gate rose, whatever the
gates after it commit.

The setup fields kept with each gate are listed below with the units that
read them. The other setup fields are read only in front of the detector and
by the dispatcher.

============ =================================================================
Unit         Setup fields kept with the gate
============ =================================================================
Sync unit    sync_mark, sync_tolerance, sync_start, sync_length
Checker      verify_len, slip_window, slip_threshold, lock_fail_bits, user_len
Statistics   event_gap
Capture      event_gap
Averager     nco_step, user_len, sync_fail, no_progress
============ =================================================================

A gate with no measure or average command has the measure and average flags
clear. Its samples still pass through the sample path, and nothing is counted.

Commands
========

Descriptors
-----------

A descriptor is eight 32-bit words. The host writes them to QUEUE_WORD0 to
QUEUE_WORD7, and the write to QUEUE_WORD7 pushes all eight words as they
stand. The staging words keep their values, so a repeated command needs only
the changed words. Word 0 is common to every command, as the table shows.

======= =============== =======================================================
Bits    Field           Meaning
======= =============== =======================================================
7:0     opcode          1 measure, 2 average, 3 scope, 4 stream, 5 histo, 6 abort
9:8     channel         Must equal CHANNEL_ID
12      wait_index      Start at the first gate rise after an index pulse
13      commit_setup    Commit the shadow setup at the first gate (section 6)
31:16   cookie          Copied into the record
======= =============== =======================================================

The measure and average commands share word 1, listed below. The pattern,
target, eq_adapt and det_mode fields of these two commands also set the
sample path of the gates they own.

======= =============== =======================================================
Bits    Field           Meaning
======= =============== =======================================================
2:0     pattern         0 PRBS7, 1 PRBS9, 2 PRBS11, 3 PRBS15, 4 PRBS23,
                        5 PRBS31, 6 user pattern
5:4     target          0 PR4, 1 EPR4, 2 custom
8       eq_adapt        1 LMS adapts the taps, 0 taps fixed
9       det_mode        Detector mode, 0 ML, 1 NP (noise-predictive)
======= =============== =======================================================

The remaining words of each command are listed below. Words not listed are
ignored. A region is an offset and a length in bytes within the client's
window. Its offset is a multiple of 256, and a length of zero means up to the
end of the window.

=========== ====== ========= ==================================================
Command     Word   Bits      Field
=========== ====== ========= ==================================================
measure     2      31:0      bits, low word (checked bits to measure)
measure     3      15:0      bits, high word. Zero bits runs until abort
average     2      15:0      periods per phase, 1 to 65,535
average     2      18:16     phases, 1, 2 or 4
average     4, 5   31:0      region offset and length in the averager window
scope       1      2:0       probe (0 ADC, 1 front end, 2 interpolated,
                             3 equalized, 4 error, 5 bits, 6 timing, 7 offset)
scope       1      6:4       trigger (0 gate rise, 1 gate fall, 2 sync,
                             3 error event, 4 position, 5 level)
scope       1      8         level direction, 0 rising, 1 falling
scope       2      15:0      pre, samples before the trigger
scope       3      15:0      post, samples from the trigger on
scope       4, 5   31:0      region offset and length in the capture window
scope       6      15:0      level, signed, in the probe's sample format
scope       7      31:0      pattern position of the position trigger
stream      1      0         source, 1 bits and error flags, 0 bits only
stream      2      15:0      gates, zero runs until abort
stream      4, 5   31:0      region offset and length in the stream window
histo       1      2:0       source (0 ADC, 1 front end, 2 interpolated,
                             3 equalized, 4 error)
histo       1      11:8      shift, 0 to 15
histo       1      25:16     offset, signed
histo       2      15:0      gates, 1 to 65,535
histo       4, 5   31:0      region offset and length in the histogram window
abort       (none)
=========== ====== ========= ==================================================

Queue and Dispatch
------------------

The queue holds 16 descriptors. A push to a full queue is answered with
SLVERR, the descriptor is dropped and QUEUE_OVERFLOW is set. Whether the queue
is full is judged in the cycle of the push, before a pop in the same cycle, so
a push that meets a pop from a full queue is refused.

The dispatcher serves four engines, each running one command at a time. The
engines and their commands are listed below.

========== ================ ======================================
Engine     Commands         Unit
========== ================ ======================================
Primary    measure, average statistics, averager
Capture    scope            capture
Stream     stream           stream
Histogram  histo            histogram
========== ================ ======================================

The dispatcher pops the head of the queue only when the engine it needs is
free, so commands start in queue order, and a head whose engine is busy holds
every command behind it. Commands of different engines run at once, in the
same gates. A popped descriptor is validated first. One that fails is retired
with DESC_ERROR at once. One that passes is armed. A measure, average, stream
or histo starts at the next rising edge of i_read_gate, or at the first one
after an index pulse if wait_index is set, and owns that gate and the gates
after it until it ends. A gate that is open when a command is armed does not
belong to it. A scope starts when it is armed, or at the first index pulse if
wait_index is set. While a record is being assembled or waits for ring space,
no command is popped, so such a command stays queued and an abort in that time
flushes it.

A descriptor with opcode abort never enters the queue. Unless it is refused
as described below, it
ends every armed or active command of every engine with status ABORTED, then
retires every queued descriptor in queue order with status FLUSHED, then
writes its own record with status DONE. An aborted command hands no further
beat to the DMA, and its record waits for the write responses of the bursts
that carry the beats it had handed over. For an aborted histo the DMA grants
no burst from the cycle in which the abort reaches the engines (w + 1 below),
so with AWREADY high its last AW handshake is in cycle w + 1 at the latest.
The Scope section gives the bursts of an aborted scope. The ABORTED records
are written in engine order (primary, capture, stream, histogram), then the
FLUSHED records, then the abort's own.
Descriptors pushed after the abort are not flushed and run as usual.

A write to QUEUE_WORD7 is decided in cycle w, the last cycle before its B
response is presented. That is the cycle of the last of its AW and W
handshakes. The opcode in staging word 0 in cycle w makes the write an
abort. The dispatcher counts an abort from cycle w of its write until the
cycle in which its record is handed to the record writer, both included, and
counts at most four. A push is refused when the fill level in cycle w is 16,
and an abort when the count in cycle w is four. A refused push or abort is
answered with SLVERR and changes nothing, and QUEUE_OVERFLOW is set from
cycle w + 1. No write is held, so a write of RING_RD is accepted while
aborts wait for ring space. The push or abort reaches
the queue and the dispatcher in cycle w + 1 and takes the staging words as
they stand in that cycle. No write can change them there, because AWREADY and
WREADY are low while BVALID is high, so the next write is accepted in
cycle w + 2 at the earliest. The table gives what other requests see, with
cycles counted from w.

=========================================== ==============================================
Request                                     Outcome
=========================================== ==============================================
Read of QUEUE_STATUS or STATUS with its AR  The state before the push or abort
handshake in cycle w or w + 1
Read of QUEUE_STATUS with its AR handshake  The fill level counts the pushed descriptor
in cycle w + 2
Next push, accepted in cycle w + 2 or later Judged against a fill level that counts the
                                            first push, so a push that fills the queue
                                            refuses the next one with SLVERR
Staging word write after a push or abort    Accepted in cycle w + 2 or later, and the
                                            descriptor or cookie already taken keeps its
                                            value
Push accepted after an abort                Not flushed, runs as usual
Pop by the dispatcher in cycle w or w + 1   A push is judged against the fill level
                                            before that pop. An abort does not flush the
                                            popped descriptor, which is retired with its
                                            validation result (DESC_ERROR) or ABORTED
End of a command met in cycle w + 1 or      The command keeps its own status under an
earlier                                     abort. An end met in cycle w + 2 or later
                                            gives ABORTED
i_rst_n low in cycle w + 1                  The B response is not presented, as bvalid
                                            is low while i_rst_n is low, and the push
                                            or abort is lost with the rest of the state
=========================================== ==============================================

The cycle in which a command meets its end is listed below for the commands
that an abort can meet at their end.

======= ====================================================================
Command End met in
======= ====================================================================
measure The cycle of the increment that brings CHECKED to bits, so a read of
        CHECKED with its AR handshake in the next cycle holds bits. For
        LOCK_FAIL by lock_fail_bits, ERR_LATENCY + 5 cycles after the block
        that holds the limit bit leaves the checker, the cycle in which
        statistics counts that block, whatever the gate does afterwards
scope   The cycle after the DMA takes the last beat of the drain window
        (cycle E of the DMA section)
histo   The cycle after the DMA takes the last of the 64 beats of the bins
        (cycle E of the DMA section)
======= ====================================================================

The validation rules are listed below. The first failing rule gives the cause
in record word 1.

===== ====================================================================
Cause Rule
===== ====================================================================
1     opcode is 1 to 5
2     channel equals CHANNEL_ID
3     measure and average: pattern is 0 to 6, and for the user pattern
      USER_LEN is 1 to 4,096
4     measure and average: target is 0 to 2
5     average: the pattern period is 127 to 2,047 bits (PRBS7, PRBS9,
      PRBS11, or the user pattern with USER_LEN 127 to 2,047)
6     average periods >= 1 and phases 1, 2 or 4; scope pre and post are
      multiples of 8, post >= 8 and pre + post <= 32,768, probe 0 to 7 and
      trigger 0 to 5; histo source 0 to 4 and gates >= 1
7     the region lies inside the client's window, its offset is a multiple
      of 256, and it holds the command's output: average the size of
      section 7.4, scope 2 * (pre + post) bytes, histo 1,024 bytes, stream
      two beats
8     commit_setup is set on a scope, stream or histo
===== ====================================================================

Rules 3 and 5 read the USER_LEN the command runs with: the shadow copy for a
measure or average with commit_setup that is popped while SETUP_COMMIT is
set, else the committed copy.

In gates that no measure or average owns, the sample path takes its pattern,
target and eq_adapt from the DEFAULTS fields of the committed setup, so a
scope, stream or histo alone still has detected bits, a checker and error
flags. Nothing is counted in such gates.

Measure
-------

A measure owns every gate from its start until it ends. At the first of its
gates the counters are cleared (when the first block of that gate reaches the
statistics unit). In every gate it owns, the sync unit searches for the mark,
the checker locks and checks, and the statistics unit counts.

A measure with bits greater than zero ends with DONE when CHECKED reaches
bits. The bit that brings CHECKED to bits is the last bit counted by any
counter, and later bits of that gate are not counted. A measure with bits zero
runs until an abort. A measure also ends with SYNC_FAIL after sync_fail
consecutive gates without a mark, and with LOCK_FAIL after lock_fail
consecutive gates with a mark in which the checker never locked, or when
lock_fail_bits data bits have been received without lock since the last lock
or since the measure started. A gate without a mark is a sync miss only: it
neither counts toward the run of gates without lock nor ends that run. A
limit of zero disables that ending.

Average
-------

An average owns its gates as a measure does, and runs the sync unit and the
checker in them, but counts nothing. It adds the offset stream into one
accumulator per position of the pattern period P and per phase, then
correlates the averages with the pattern and writes the averages, the
transition response and the results.

The positions and passes follow the rules below.

- Data bit k of a gate has position p(k), counted from 0 at the first data
  bit after the mark. Its sample is the offset-stream sample of the same bit
  index k, which the equalizer's alignment line delivers together with the
  checker output of bit k. The accumulator of a sample is A_j(p(k) mod P).
- Pass j (j = 0 to phases - 1) takes its samples at the offset quarter
  q = j * 4 / phases, so the offset stream is at the T-instant plus q * T/4
  plus phase_offset. The averager sets the quarter when the command starts
  and when a pass ends.
- Every offset-stream block carries the quarter of its lane 0. Pass j begins
  at the first data bit with p mod P = 0 that arrives in a block whose
  quarter is q, or in a later block. Its samples then go to consecutive
  positions, and the pass ends after exactly periods * P samples.
- When a gate ends in mid-pass, the pass resumes in a later gate at the first
  data bit whose position mod P is the next one due and whose block carries
  quarter q. Every position of a phase therefore gets exactly periods
  samples.
- A gate without a mark, or one whose data bits add nothing, is a gate
  without progress. The average ends with SYNC_FAIL after sync_fail
  consecutive gates without a mark, and with NO_PROGRESS after no_progress
  consecutive gates without progress. A limit of zero disables that ending.

After the last pass the averager computes, for each phase j and lag l from
-32 to +32,

  C_j(l) = sum over p = 0 to P - 1 of A_j(p) * a((p - l) mod P)

with a(i) = +1 where the pattern bit d(i) is 1 and -1 where it is 0, and the
transition response h_j(l) = C_j(-32) + C_j(-31) + ... + C_j(l). Sums are
held in 48 bits and written saturated to signed 32 bits. The responses are
interleaved by phase into the sequence h[n] = h_j(l), n = (l + 32) * phases
+ j, whose sample n lies at t[n] = (l + j / phases) T.

The sequence is then sharpened, because the offset stream's interpolator
passes content above 0.4 of the ADC sample rate with less than unit gain
and so widens narrow pulses. With phases = 2^k and N = 65 * phases, every
h[n] is replaced by

  h[n] + floor(G * (2 * h[n] - h[n-1] - h[n+1]) / 2^(10 - 2k))

saturated to signed 32 bits, where h[-1] = h[0], h[N] = h[N-1] and the
neighbours are the values before sharpening. The transition response h below
is the sharpened sequence.

The gain G follows the bit period. It is read from the nco_step of the setup
in effect at the average's first gate (TR_STEP, T in samples with 28
fraction bits). For 2^28 <= nco_step < 2^28 + 2^26 (T from 1 to 1.25
samples), G is the entry floor((nco_step - 2^28) / 2^22) of the table
below, whose bins are 1/64 sample wide. For every other nco_step G is 0.
The table lists the first nco_step of each bin.

=== ========== ======== ==
Bin nco_step   T from   G
=== ========== ======== ==
0   10000000   1.000000 15
1   10400000   1.015625 15
2   10800000   1.031250 15
3   10C00000   1.046875 14
4   11000000   1.062500 11
5   11400000   1.078125  8
6   11800000   1.093750  6
7   11C00000   1.109375  5
8   12000000   1.125000  4
9   12400000   1.140625  3
10  12800000   1.156250  2
11  12C00000   1.171875  1
12  13000000   1.187500  1
13  13400000   1.203125  0
14  13800000   1.218750  0
15  13C00000   1.234375  0
=== ========== ======== ==

The gains are fitted to the interpolator's own coefficients. For a bit period
of T samples, D(f) is the interpolator's response at f cycles per sample,
averaged over mu from 0 to 1. The gain g is the weighted least-squares fit of
1 + 2 g (1 - cos(2 pi f T / 4)) to 1 / D(f) for f from 0 to 1 / (2T), with
the weight exp(-2 pi T f) of a Lorentzian pulse of PW50 = 2T, and the sums
are taken over eight values of T spread evenly across the bin. G is 64 g
rounded to the nearest integer and limited to 0 to 15. From T = 1.25 to
T = 4 the fit rounds to 0. The same G serves one and two phases, whose
shifts keep the low-frequency response of the four-phase fit.

The peak is the largest h[n], the first one where several are equal, at
index m. If m is the first or last index the results are zero and FLAGS bit
3 is set. Otherwise a parabola through h[m-1], h[m] and h[m+1] gives the
peak value H and its time tp. The left half-peak crossing lies between the
last index n before m with h[n] below H/2 and n + 1, and the right one
between the first index n + 1 after m with h[n+1] below H/2 and n. A sample
equal to H/2 is not below it. Each crossing is found on the cubic through
h[n-1], h[n], h[n+1] and h[n+2] (Lagrange form over those four sample times)
by bisection to 1/65,536 of the sample spacing. Where a crossing needs a
point beyond the ends of h, the end sample is repeated. Where no sample
between m and an end of h lies below H/2, the time of that end sample is the
crossing. PW50 is the time from the left to the right crossing. If h[m] is
itself below H/2, as it is whenever H is negative, h does not cross H/2 and
the PW50 written is free. H and tp are then written as usual, with FLAGS
bit 3 clear. The results are written with the precision given in the Records
section, and each one that is not free matches the model's floating-point
calculation on the same h to within 2^-12 T in time and 2^-16 of H in value.

The averager writes two arrays into its region, each starting on a 16-byte
boundary. The averages come first, word j * P + p holding A_j(p) as a signed
32-bit sum. The transition response follows at byte offset R = 16 *
ceil(phases * P / 4), word n of it holding h[n]. The output size is R + 16 *
ceil(65 * phases / 4) bytes, and the region must hold it (rule 7). An abort
at any point, the calculation included, ends the average with ABORTED and
writes nothing more.

Scope
-----

A scope records one probe into a ring of 36,864 samples from the cycle it
starts. Each valid probe cycle writes eight 16-bit samples, lane 0 first. The
first trigger after the start sets the trigger cycle T0. The ring then
writes post / 8 cycles from T0 on, T0 included, and freezes. It drains the
cycles from T0 - pre / 8 through the capture client into the region, or from
the oldest cycle written if fewer than pre / 8 were written before T0. These
cycles form the drain window. The ring is not written while it drains.
Triggers after the first are ignored and counted in the record. The probes
are listed below.

===== ============= ====================== =================================================
Probe Name          Valid cycles           Sample of lane i
===== ============= ====================== =================================================
0     ADC           i_sample_valid         i_sample lane i, sign-extended
1     front end     front-end output valid front-end lane i, sign-extended
2     interpolated  repacked main blocks   T-sample i of the block, zero for i >= count
3     equalized     aligned blocks         y of lane i (aligned with the checker output)
4     error         equalizer error blocks e of lane i
5     bits          checker output blocks  bit 0 detected bit, 1 reference bit, 2 error,
                                           3 checked, 4 data, 5 locked, 6 i < count
6     timing        every cycle of a gate  0 phase error of the detector (Sample Path
                                           Arithmetic), 1 and 2 integrator bits 15:0 and
                                           31:16, 3 to 5 NCO phase P bits 15:0, 31:16 and
                                           33:32 sign-extended, 6 bit 0 acquiring, set
                                           while the zero-phase start's fit runs or the
                                           gate's T-sample index is below acq_len
7     offset        aligned blocks         offset-stream sample i, zero for i >= count
===== ============= ====================== =================================================

The NCO phase P of the timing probe is the time of the first T-instant of the
next cycle, counted from that cycle's first input sample, in input samples
with 28 fraction bits.

The triggers are listed below. A trigger is taken only once the ring holds
at least one cycle.

======= ============= ==================================================
Trigger Name          Event
======= ============= ==================================================
0       gate rise     The first probe cycle of a gate
1       gate fall     The probe cycle holding the last sample of a gate
2       sync          The checker block holding the first data bit
3       error event   The checker block holding the first error of an
                      error event (Statistics section)
4       position      The checker block holding a checked bit whose
                      position equals word 7
5       level         The probe cycle holding the first sample s with
                      s_prev < level <= s (rising) or s_prev > level >= s
                      (falling), s_prev the sample before s on the probe
======= ============= ==================================================

T0 is the probe cycle that holds the event. For an event of the checker
output on the equalized, bits and offset probes this is the block of the
event itself. On the interpolated and error probes it is the block of the
same bit index, because the path between them and the checker has a fixed
latency in blocks. On the ADC, front-end and timing probes the trigger is
moved back by the fixed latency in cycles between the probe's tap and the
checker output, so T0 lies within 4 probe cycles of the cycle whose samples
produced the event. The record gives the lane of the event within T0.

Samples are written in time order, sample i at byte 2i of the region, eight
to a beat. The record gives the number of samples of the drain window before
T0 and from T0 on. An abort during fill or drain ends the scope with ABORTED
after the bursts already issued have completed, and the next scope starts
with an empty ring. The record of an aborted scope still gives the drain
window, or zero for both counts if the ring had not frozen, while LENGTH
gives the bytes of the bursts that have their write response, an error
response included. A scope meets its end in the cycle after
the DMA takes the last beat of the drain window, and an abort that reaches
the capture unit in that cycle or later leaves it DONE. An aborted scope
discards its region once its ring has emptied. Until then the DMA can still
grant a burst that is complete (DMA section) with the beats taken up to the
abort cycle, but it grants no burst that waits for the close. A scope whose
drain window fits in one burst that waits for the close therefore issues no
burst after the abort.

Stream
------

A stream writes the checker output of its gates into its region, in the
order of bit indices, as 16-byte beats. Bit 0 of a beat is its earliest bit.
The formats are listed below.

========== ============================================================
Source     Beat
========== ============================================================
bits       Bits 127:0 are 128 detected bits
bits and   Bits 63:0 are 64 detected bits, and bits 127:64 their error
errors     flags (bit 64 + i the flag of bit i)
========== ============================================================

A gate's data covers every detected bit of the gate from bit index 0. A
partial last beat is filled with zeros. One trailer beat follows each gate's
data, with the words below.

===== =============================================================
Word  Content
===== =============================================================
0     Bits of the gate written before the trailer
1     Bit 0 abort, bit 1 overrun, bit 2 truncated: the gate was cut
      short
2     Number of the gate within the command, from 0
3     Zero
===== =============================================================

A stream covers gates consecutive gates (zero runs until abort) and runs on
across gate boundaries. It ends with DONE after the trailer of its last gate.
When the region has room for one beat only, the stream writes the trailer of
the current gate there and ends with TRUNCATED. When the stream buffer cannot
take a beat, the stream stops at that beat, writes what is buffered and a
trailer with the overrun flag, and ends with OVERRUN. Bits after the lost
beat are not written. On abort it writes the trailer of the current gate with
the abort flag. An abort in mid-gate first writes the bits packed so far as
a last, zero-filled beat, and an abort between gates writes no trailer. The
DMA serves the stream before every other client.

A beat that is due while the previous trailer still waits for the buffer, or
in the cycle in which it is taken, is lost as at a full buffer, and so is the
end of a gate that arrives while the previous trailer waits. When the trailer
of a complete gate fills the region and gates remain, the stream ends with
TRUNCATED after it, and that trailer has no flag set.

Histogram
---------

A histo command counts the samples of its source in 256 bins over gates
consecutive gates. Sample s, a signed integer in its source's own format,
goes to bin min(max((s >>> shift) + offset, 0), 255). Bins are 32-bit
counters that saturate. The sources are listed below.

======= ============== ================================================
Source  Name           Samples of an owned gate
======= ============== ================================================
0       ADC            Every lane of every valid input cycle while
                       i_read_gate is high, 8 bits
1       front end      Every lane of the front-end output of the gate,
                       10 bits
2       interpolated   The T-samples of the gate, 10 bits
3       equalized      y of every T-sample of the gate, 10 bits
4       error          e of every T-sample of the gate, 12 bits
======= ============== ================================================

Sources 2 to 4 count every T-sample that the timing unit emits in the gate,
from the first one on. The T-samples of the zero-phase start's fit are
counted too. Up to the third window they are taken at the free-running
phase, with the NCO stepping by nco_step from the gate's first input sample,
and their e is formed against the detector's decisions, because the checker
has not locked yet. These samples widen the distributions of a short gate,
so a histogram of the settled path needs gates that are long against the
zero-phase start. Because the fit's corrections may add or skip T-instants,
the count of a gate can differ from the bit cells it covers.

After its last gate the unit writes the 256 bins, bin b at byte 4b, as 1,024
bytes into the region and ends with DONE. The bins are clear again before the
next histo can start. The gates counted include a gate cut short by an abort.
A histo meets its end in the cycle after the DMA takes the last of its 64
beats, and an abort that reaches the histogram unit in that cycle or later
leaves it DONE. An earlier abort during the readout writes no further burst.
Bursts granted before the abort complete, and the beats that the DMA holds
for a later burst are dropped.

Records
-------

Every descriptor produces exactly one record of 256 bytes, 64 little-endian
32-bit words, written to the record ring as one 16-beat burst. Word w sits at
byte 4w of the record. A record is written only after every data burst of its
command has its write response. Records are written in the order in which
commands end. The layout is listed below. A 48-bit value takes two words,
bits 31:0 first and bits 47:32 in bits 15:0 of the second.

======== ============ ==================================================
Words    Name         Content
======== ============ ==================================================
0        HEAD         Bits 7:0 opcode, 15:8 status, 31:16 cookie
1        FLAGS        Bit 0 a counter saturated, bit 1 bus error,
                      bit 2 slip unresolved, bit 3 no peak,
                      bits 11:8 descriptor error cause
2        SEQUENCE     Record number (RING_WR value it is written at)
3        SATURATED    Bit i set if counter i saturated, bit 26 for
                      PRED_ERR
4..55    COUNTERS     Counters 0 to 25 in the order of section 5.4,
                      two words each
56, 57   ADDRESS      First address written, bits 39:0
58       LENGTH       Bytes written to the client window
59..63   RESULT       Command-specific result, listed below
======== ============ ==================================================

FLAGS bit 2 is set when a relock of the measure had a slip beyond +/-8 bits.
LENGTH counts the bytes of the bursts that have their write response. For a
scope that ends DONE it equals 2 * (word 59 + word 60), and for an aborted
scope it can be smaller, because words 59 and 60 still describe the whole
drain window.
A command's record carries the counters as they stand when it ends. Records
of commands other than measure carry zero counters. The result words are
listed below.

=========== ======= ===========================================================
Command     Word    Result
=========== ======= ===========================================================
measure     59      Bit 0 det_mode of the measure
measure     60      Predictor taps in force at the end, p1 in bits 8:0 and
                    p2 in bits 24:16
measure     61, 62  PRED_ERR, 48 bits
measure     63      Zero
average     59      Peak value H, signed, in the units of h, saturated to 32
                    bits
average     60      Peak time tp in T, signed, 16 fraction bits
average     61      PW50/T, unsigned, 16 fraction bits
average     62      Samples added per position and phase (periods)
average     63      Gates owned
scope       59      Samples of the drain window before T0
scope       60      Samples of the drain window from T0 on
scope       61      Triggers ignored
scope       62      Lane of the event within T0
scope       63      Zero
stream      59, 60  Bits written, 48 bits
stream      61      Gates streamed, the cut one included
stream      62      Beats written, trailers included
stream      63      Zero
histo       59, 60  Samples counted, 48 bits
histo       61      Gates counted
histo       62, 63  Zero
abort       59..63  Zero
=========== ======= ===========================================================

The status codes are listed below.

====== ============== ======================================================
Code   Status         Meaning
====== ============== ======================================================
0      DONE           Completed
1      ABORTED        Ended by an abort while armed or active
2      FLUSHED        Removed from the queue by an abort
3      DESC_ERROR     Failed validation, not executed
4      SYNC_FAIL      Too many consecutive gates without a mark
5      LOCK_FAIL      Too many gates or bits without lock
6      NO_PROGRESS    Average added nothing for too many gates
7      TRUNCATED      Stream reached the end of its region
8      BUS_ERROR      Completed, and a write response was an error
9      OVERRUN        Stream buffer overflowed, data after the loss dropped
====== ============== ======================================================

Every data command writes only inside the region of its descriptor. Its record
gives the first address and the number of bytes written (words 56 to 58).


Sample Path
===========

Media Format
------------

A gate covers one sector as written on the media: a 2T preamble (the bits
1100 repeated), the 32-bit sync mark, and data. NRZ bit 1 is written as +1
and bit 0 as -1. Written bit j occupies the bit cell from jT to (j + 1)T, and
a transition between bits j - 1 and j lies at jT. The bit index counts
detected bits from zero at the first equalizer output of the gate. Detected
bit k is decided from equalizer output y(k), whose main tap weights T-sample
k - main_tap (section 8.3).

The timing loop places the T-instants where the gate's target expects its
samples. With the transition response of the target h(j) = g0 + ... + gj and
its centre c = sum(j * abs(h(j))) / sum(abs(h(j))), the T-instants sit at
(j + 1 - frac(c))T for integer j, that is at the bit cell centres for PR4 (c
= 0.5) and on the cell boundaries for EPR4 (c = 1). For a custom target the
preamble's response at the cell centres has the components I = g0 - g1 - g2 +
g3 and Q = g0 + g1 - g2 - g3. The T-instants sit at the cell centres when the
smaller of abs(I) and abs(Q) is at least 53/128 of the larger, as for PR4, and
on the cell boundaries otherwise.

Front End and Timing
--------------------

The front end removes the DC offset, corrects the asymmetry and scales the
input with a gain that its loop sets on the preamble during agc_cycles
cycles from gate start and then holds for the rest of the gate. The timing
unit emits T-samples only while the gate is open, from the first sample of
the gate. The arithmetic of the loops is given in the Sample Path Arithmetic
document.

The timing error is the Mueller-Muller product of the T-samples and the
slicer levels, so the timing loop's gain grows with the product of the
equalized amplitude and the target's levels. TR_GAIN is set for EPR4 at the
reset TARGET_GAIN, and a target whose levels are several times larger needs
its loop gains lowered to match. PR4 at a gain of 593, for example, with the
equalizer output near the clipped levels, gives products about eight times
those of EPR4 at the reset gain.

With zps_enable set, the zero-phase start fits a line of phase against
T-sample index over the preamble and corrects the NCO after every window.
The T-samples from fit_start on are cut into N consecutive windows of 16,
with N = fit_len / 16 rounded down and at most 32. Each window gives the
phase of the preamble tone, to which the correction in force is added back,
weighted by the count of the window's T-samples that each correction moved.
After each window from the third on, the unit moves the NCO phase to the
line's value and sets the NCO step to its slope, clamped to 2^-9 + 2^-12
(0.22 %) of nco_step, the integrator's own limit. A correction that lands
on the windows and would place a T-instant before the start of its cycle
is applied one T later, so the gate skips one preamble T-instant. A window
whose tone is too weak for a phase (an erased preamble) enters no sum and is
followed by no correction, so a gate without three usable windows keeps the
free-running phase. The loop filter runs from twelve cycles after the
last window's correction, with acquisition gains up to T-sample acq_len. A
correction moves the T-samples from at most 10 cycles after the cycle that
holds its window's last T-sample, later only by cycles without samples. A
gate that ends inside the fit ends it, and nothing of the fit carries into
the next gate. With zps_enable clear the loop starts at the gate's first
T-sample with the acquisition gains, and no acquisition time or final phase
is promised.

The corrections may skip T-instants, so the number of T-samples up to
the last window can differ from the bit cells they cover. After the last
correction the timing unit never drops or repeats a T-sample. For a preamble
of 300 bits from gate start, the Sample Path Arithmetic document gives the
fit_start and fit_len for 1.92, 2.7 and 3.6 Gb/s.

The offset stream carries the interpolated, unequalized readback at the main
T-instant plus offset_quarter * T/4 plus phase_offset, with the same count
and lanes as the main stream.

Equalizer and Detector
----------------------

The equalizer output is y(k) = c0*x(k) + c1*x(k-1) + ... + c9*x(k-9), with
ci the value of EQ_TAPi, for T-samples x(k) of the gate, k = 0 to N - 1, with x(k) = 0 for k < 0 and N the
number of T-samples of the gate. It has one output per T-sample, in blocks of
the same count and flags, so the history comes from the previous block of the
same gate. The host programs taps whose centre is the main tap. T-sample j is the one at
the start of bit cell j for EPR4 and at its centre for PR4, and the target's
response to the transition into bit j peaks one output after it, so written
bit j is decided as detected bit j + main_tap - 1. The first main_tap detected bits of a gate carry the filter's
start, and the written bits of the gate's last main_tap T-samples are never
decided. The targets are
listed below, with g the TARGET_GAIN.

========== ===========================
Target     Taps g0 to g3
========== ===========================
PR4        g, 0, -g, 0
EPR4       g, g, -g, -g
custom     TARGET_TAP0 to TARGET_TAP3
========== ===========================

The ideal sample yhat(k) is g0*a(k) + g1*a(k-1) + g2*a(k-2) + g3*a(k-3)
clipped to -512 to +511, with a = +1 for bit 1 and -1 for bit 0, and the
error is e(k) = y(k) - yhat(k). The bits a are the checker's reference bits
while it is locked and the detector's decisions otherwise. Taps are loaded
from the committed setup at the first gate of every measure or average
command and at every gate that no such command owns. LMS adaptation runs in
a gate whose eq_adapt is set while eq_freeze is clear, eq_adapt being the
descriptor's field in gates of a measure or average and default_eq_adapt in
other gates. The adapted taps carry over between the gates of one measure or
average command. The error of a block is formed with the target of its own
gate, and its step with that gate's eq_adapt, eq_freeze, mu_shift and
main_tap, however many gates follow it into the filter before it reaches the
error stage. A gate that loads the taps drops the steps of the gates before
it that are still in the error stage.

The detector is a maximum-likelihood sequence detector for the target over
sliding windows of 128 bits, deciding 64 bits per window. Its output block
leaves DET_LATENCY cycles after the input block, with the same count and
flags, in both detector modes.

The PR4 and EPR4 taps are exact for every TARGET_GAIN and reach +/-1,023.
Every stage that uses a level of the target clips it to the range of the
equalizer output, -512 to +511. The ideal samples yhat of the error stage
and the levels of the timing slicer are clipped so, and the detector clips its
levels as the Block Viterbi Detector document gives. A target whose levels lie
beyond that range is therefore met by a saturated equalizer output, whose
error is 0, and the timing slicer decides among the clipped levels for every
TARGET_GAIN. ENERGY and MSE are formed with the clipped yhat.

Noise-Predictive Detection
--------------------------

A gate's detector mode is the det_mode of the measure or average that owns
it, and default_det_mode in other gates. ML mode is the detector of section
8.3. In NP mode the detector is a noise-predictive maximum-likelihood
detector of predictor order 2. Each window is whitened with one pair of
predictor taps p1, p2,

  z(k) = y(k) - p1 y(k-1) - p2 y(k-2),

with y(k) = 0 for k < 0, and decided against the whitened target
h = (g0, g1, g2, g3) * (1, -p1, -p2), whose six taps make a sample's ideal
value depend on bits k to k - 5. The detector keeps the eight states of
bits k - 1 to k - 3 and, for each state, the two older bits of its survivor
path. The taps of a window are those in force in the cycle in which the
block that starts the window enters the detector, and the window keeps them
and their levels to its end. Taps that change while engines hold windows of
two gates, or a mode that changes between gates, therefore never mix within
a window. The quantization, metric widths and tie rules are given in the
Block Viterbi Detector document.
With p1 = p2 = 0 the NP mode decides as the ML mode does.

The predictor taps are loaded from NP_TAPS at the first gate of every
measure or average command and at every gate that no such command owns, in
the same cycles as the equalizer taps. They adapt in a gate of NP mode while
np_adapt is set and np_freeze is clear, and the adapted taps carry over
between the gates of one command. Adaptation uses the equalizer error e(k)
of every T-sample of the gate, in the blocks in which the error stage forms
it (e(k) = 0 for k < 0). With taps p1, p2 in units of 1/128, the prediction
error is

  eps(k) = e(k) - floor((p1 e(k-1) + p2 e(k-2)) / 128)

and once per block, after the block's last lane, each tap takes a sign-LMS
step over the block's lanes 0 to count - 1, with sgn(0) = 0:

  D(i)   = sum over k of sgn(eps(k)) * e(k - i),      i = 1, 2
  acc(i) = sat(acc(i) + floor(D(i) * 2^16 / 2^np_mu_shift))
  p(i)   = floor(acc(i) / 2^16)

Each tap is kept in a 25-bit accumulator with 16 fraction bits below the tap
unit, loaded as p(i) * 2^16, and saturated at -256 * 2^16 and 256 * 2^16 - 1,
so p(i) stays within -2.0 to 1.992. The taps of a block are those in force
when the error stage forms it. A block's step is in force for the blocks
that the error stage forms from the fifth cycle after it on, so a block sees
the steps of every block formed at least five cycles before it, and blocks
that follow each other closely see the steps of their predecessors late. A
gate that loads the taps leaves the taps of the gates before it to their
blocks still in the error stage, and their steps never reach the loaded
taps. The mode, np_adapt, np_freeze and np_mu_shift of a block are those of
its own gate.
PRED_ERR sums eps(k)^2 over the checked bits of measured gates, with eps(k)
formed from the taps of its block. In gates of ML mode eps(k) = e(k), so
PRED_ERR adds what MSE adds. The record of a measure carries its mode, the
taps in force in the cycle it ends and PRED_ERR.

Sync Mark
---------

The mark is found at bit index i if the Hamming distance between detected bits
i to i + 31 and sync_mark (bit 31 against bit i) is at most sync_tolerance,
and sync_start <= i < sync_start + sync_length. The smallest such i is taken,
and the first data bit, position 0, is bit i + 32. A gate has at most one
mark. A gate in which no index of the window qualifies, including a gate that
ends before the window is passed, is a sync miss. Bits from position 0 to the
end of the gate are data bits.

Patterns
--------

The PRBS patterns follow ITU-T O.150, as the table shows. The sequence a(k)
obeys a(k) = a(k-n) XOR a(k-m), and the generator is in its all-ones state at
position 0, so a(0) to a(n-1) are all one. The data bit at position k is d(k)
= a(k) XOR inv.

========= ================== ===== ===== ======
Pattern   Polynomial         n     m     inv
========= ================== ===== ===== ======
PRBS7     x^7 + x^6 + 1      7     6     0
PRBS9     x^9 + x^5 + 1      9     5     0
PRBS11    x^11 + x^9 + 1     11    9     0
PRBS15    x^15 + x^14 + 1    15    14    1
PRBS23    x^23 + x^18 + 1    23    18    1
PRBS31    x^31 + x^28 + 1    31    28    1
========= ================== ===== ===== ======

The user pattern is d(k) = USER_PATTERN bit (k mod user_len).

Lock and Slips
--------------

The checker handles each gate on its own for lock, and starts unlocked at
position 0. The pattern position of a checked bit is the position of the
reference bit it is compared with.

A verify_len, slip_window or lock_fail_bits of 1 to 7 acts as 8, and a
verify_len or slip_window of 0 also acts as 8, in every rule below. A
USER_LEN of zero acts as one.

PRBS lock is by self-synchronization. For each data bit at position p >= n,
the prediction is r(p-n) XOR r(p-m), where r = d XOR inv are the received bits
in the generator's domain. A prediction is correct if it equals r(p). A run
counter counts consecutive correct predictions. It restarts at zero on a wrong
prediction and on any bit whose n preceding r bits are all zero, so a constant
stream that is the generator's lock-up state never locks. Lock is declared at
the bit where the run reaches verify_len. From the next bit on, the reference
generator runs free from the received state, and every data bit is checked.
On clean data the first checked bit is therefore at position n + verify_len.

User pattern lock is by alignment. At position 0 the reference starts at
pattern bit 0 and runs on. The first verify_len data bits are compared. If
all match, lock is declared at position verify_len - 1. If one differs, the
checker relocks as below.

While locked, the checked bits are cut into consecutive windows of
slip_window bits, starting at the first checked bit. When the errors in the
current window exceed slip_threshold, lock is lost at that bit, LOCK_LOSS
counts one, and the following bits are unchecked until the next lock. Bits
received while unlocked count in BITS but not in CHECKED. The bit on which lock
is declared is such a bit, and it counts toward lock_fail_bits.

PRBS relock runs the self-synchronization again while the old reference runs
on. When the new lock is declared, the new reference is compared with the old
one at offsets s from -8 to +8. The slip size is the s for which the old
reference delayed by s bits equals the new one (s > 0 when s bits were
inserted into the data, s < 0 when bits were lost). If none matches, the slip
is unresolved. The user pattern relocks by testing the 17 alignments s = -8 to
+8 against the running reference in parallel, each with its own run counter
of consecutive matches. The first alignment to reach verify_len is taken; if
several reach it on the same bit, the one with the smallest magnitude of s wins, and of
two of equal magnitude the negative. SLIPS counts each relock whose s is nonzero or
unresolved, and SLIP_NET adds each resolved s.

Statistics
----------

An error event begins at a checked error and ends after event_gap consecutive
correct checked bits. Its length is the number of bits from its first to its
last error, both included. An event still open when lock is lost, the gate
ends or the measure ends is closed there. EVENT_k counts the events of length
k, and EVENT_16 those of length 16 or more.

ENERGY sums yhat(k)^2 and MSE sums e(k)^2 over the checked bits, with yhat
from the reference bits. The host takes SNR = 10 log10(ENERGY / MSE).

Internal Interfaces
===================

Block Stream
------------

Every unit from the repacker to the statistics passes blocks of eight lanes
with the header below, defined once in wgx_pkg as blk_hdr_t.

======== ====== ==============================================================
Field    Width  Meaning
======== ====== ==============================================================
valid    1      The block is present in this cycle
first    1      First block of a gate
last     1      Last block of a gate
tag      1      Toggles with every gate
count    4      Valid lanes, 0 to 8, in lanes 0 to count - 1
======== ====== ==============================================================

The first gate after reset has tag 0. Lane 0 is the earliest. count is 8 except in the last block of a gate, which
holds 0 to 7 samples. A last block with count 0 carries no samples and only
closes the gate. Blocks of one gate are consecutive and never interleave with
another gate's. A unit changes its per-gate state when the block marked first
reaches it, never on i_read_gate. The detector, checker and statistics,
whose pipelines can hold two gates at once, keep two context copies selected
by the tag. Between the equalizer's filter and its error stage lie up to
eight gates that rise at least 40 cycles apart. The equalizer keeps the
context of each in order, from the gate's first block at the filter until
that block reaches the error stage and the noise predictor.

The streams between the units are listed below.

============ ============== ============== =====================================
From         To             Type           Content
============ ============== ============== =====================================
frontend     timing         fvec_t         Eight front-end samples, gate, start
timing       repack         tvec_t         0 to 8 T-samples, main and offset
repack       equalizer      rblk_t         Blocks of 8 main and offset samples
equalizer    detector,      yblk_t         Equalized samples y
             timing
detector     sync           bblk_t         Detected bits
sync         checker        sblk_t         Bits, data mask, sync found or miss
checker      equalizer,     cblk_t         Bits, reference, errors, lock, slips
             statistics
equalizer    statistics     eblk_t         yhat, e and checked mask
equalizer    statistics     pblk_t         eps and checked mask
equalizer    detector       np_tap_t [1:0] Predictor taps in force, each cycle
equalizer    averager,      ablk_t         x, y and offset stream aligned with
             capture                       the checker output
============ ============== ============== =====================================

Fixed Latencies
---------------

The latencies below are constants of wgx_pkg that every unit relies on.

============ ======== ========================================================
Name         Cycles   From, to
============ ======== ========================================================
DET_LATENCY  256      Detector input block to detector output block
CHK_LATENCY  8        Detector output block to checker output block
ERR_LATENCY  3        Checker output block to equalizer error block
PRED_LATENCY 2        Equalizer error block to prediction error block
============ ======== ========================================================

The equalizer's alignment line delays x, y and the offset stream by
DET_LATENCY + CHK_LATENCY cycles, so it meets the checker output of the same
block.

Engines
-------

The dispatcher drives each engine unit with an eng_cmd_t and takes back an
eng_rsp_t, both in wgx_pkg. arm is a one-cycle pulse when a validated command
is armed, and desc and tag hold from then until the unit reports done. abort
is a one-cycle pulse. The histogram unit discards an open DMA region in the
cycle of abort, so that none of its bursts is granted from then on. done is
a one-cycle pulse after the unit has closed its DMA region and every burst
of the command has its write response, with status, flags and the five
result words of the record valid in that cycle. flags is ORed into record
FLAGS bits 3:0. busy is high from the cycle after arm through the cycle of
done.

The gate context carries, for the capture, stream and histogram engines, an
own bit and the tag of the command that owns the gate. A unit takes a gate
when the first block of the gate reaches it with own set and the tag of its
own command. tag toggles with every command armed on an engine, so blocks of
a gate that an earlier, aborted command owned are never taken by the next.
The dispatcher sets own for exactly the gates a command covers, from its
first gate rise to the gate in which it ends.

The averager drives the quarter of the offset stream into the timing unit
(o_quarter to i_avg_quarter), which uses it in gates of an average command.
The averager reads the user pattern through the checker's read port, one
32-bit word a cycle, one cycle after the address.

The engine units and their DMA clients are listed below.

============= ============ =====================================================
Unit          DMA client   Sample inputs
============= ============ =====================================================
wgx_averager  3 averager   ablk_t from the alignment line, cblk_t
wgx_capture   1 capture    i_sample, fvec_t, rblk_t, ablk_t, eblk_t, cblk_t,
                           timing_probe_t
wgx_stream    0 stream     cblk_t
wgx_histo     2 histogram  i_sample and i_read_gate, fvec_t, rblk_t, yblk_t,
                           eblk_t
============= ============ =====================================================


DMA
===

Every burst is INCR with 16-byte beats and at most 16 beats, and never
crosses a 256-byte boundary or its window's end, so no burst crosses 4 KiB.
The data of a burst is buffered whole before its AW is issued, and its W
beats follow its AW handshake in AW order. At most eight bursts are
outstanding, counted from the AW handshake to the B handshake. The stream
client has priority, and the others are served round robin. o_axi_bready is
high whenever the instance is out of reset.

A burst of a data client is complete when it holds 16 beats, reaches a
256-byte boundary or reaches the end of the region. A shorter burst waits
until the client closes the region. A complete burst is granted in the cycle
after its last beat was taken, and its AW handshake follows in the next
cycle, provided that the address stage is empty, no burst of higher priority
waits, fewer than eight bursts are outstanding, the client's previous burst
was granted at least three cycles earlier and AWREADY is high. With WREADY
high and no earlier burst still sending, the first W beat of a burst of n
beats is in cycle A + 3 and its last W beat in cycle A + n + 2, where A is the
cycle of its AW handshake.

The table gives, under the same conditions, the cycle of the AW handshake of
the burst that carries a command's last beat. E is the cycle after the DMA
takes that beat, which is the cycle in which a scope or a histo meets its
end.

======= =================================================== ============
Command Last burst                                          AW handshake
======= =================================================== ============
histo   Complete, as the bins end on a 256-byte boundary    E + 1
scope   Complete, as the drain window ends on a 256-byte    E + 1
        boundary or at the end of the region
scope   Waits for the close, which is issued in cycle E + 1 E + 3
======= =================================================== ============

A command's record is issued only after every data burst of that command has
had its B response. RING_WR advances in the cycle of the B handshake of the
record's burst, and RECORD is set in the cycle after it. An error response (SLVERR or DECERR)
sets BUS_ERROR, marks the owning command's record with the bus error flag
(status BUS_ERROR if the command would otherwise end DONE), and the transfer
continues. When the record ring is full, a record waits, and no new command
is armed until it has been written, so nothing is lost.

Error Outcomes
==============

The table lists every error the instance reports.

====================================== ===========================================================
Condition                              Outcome
====================================== ===========================================================
Push to a full queue                   SLVERR, descriptor dropped, QUEUE_OVERFLOW set
Abort while four aborts are counted    SLVERR, abort dropped, QUEUE_OVERFLOW set
Descriptor fails validation            Record with DESC_ERROR and the cause, not executed
Unmapped AXI4-Lite address             SLVERR, read data zero
Write to a read-only register          SLVERR, no change
Setup write while SETUP_COMMIT is set  SLVERR, no change
User pattern write while primary busy  SLVERR, no change
No mark in the search window           SYNC_MISS counts one, SYNC_FAIL after the limit
No lock in a gate, or lock_fail_bits   LOCK_FAIL after the limit
Errors above threshold in a window     LOCK_LOSS counts one, relock, slip counted, bits kept
Average adds nothing in a gate         NO_PROGRESS after the limit
Stream region full                     Stream stops, record TRUNCATED, TRUNCATED set
Stream buffer full                     Stream stops, buffered data written, record OVERRUN
Commit_setup on scope, stream or histo Record with DESC_ERROR, cause 8
AXI4 error response                    BUS_ERROR set, record flagged, transfer continues
Record ring full                       Records wait, no new command is armed
Counter at its limit                   Saturates, SATURATED bit and FLAGS bit 0 in the record
====================================== ===========================================================

Concurrent Requests
===================

The table gives the outcome wherever two requests can meet on one register or
resource.

============================================= ==================================================
Requests                                      Outcome
============================================= ==================================================
Setup write in the cycle of a commit          Refused, because SETUP_COMMIT is still set
Counter read while it increments              Value before that cycle's increment
Push to a full queue decided in the cycle of   Refused with SLVERR
a pop
Abort and the end of a command                The command keeps its own status if its end
                                              condition was met in or before cycle w + 1
                                              of the abort (section 7.2), else ABORTED
Abort while a popped command is validated     The command is retired with its validation
                                              result (DESC_ERROR) or ABORTED
Host read of RING_WR as a record lands        Old or new value by the AR cycle; a record
                                              counted by the value read is in memory
IRQ cause event and W1C write in one cycle    The bit stays set
Two DMA clients ready in one cycle            Stream first, then round robin; the order
                                              of bursts between clients is otherwise free
Write and read of one register at once        The read returns the value of its AR cycle
Staging word write while a push is answered   The push has taken the words of cycle w + 1,
                                              before that write can be accepted
Two pushes back to back                       The second is accepted in cycle w + 2 of the
                                              first at the earliest, and is refused if the
                                              first filled the queue
Two engines end in the same cycle             Records in engine order: primary, capture,
                                              stream, histogram
Trigger while a scope fills post or drains    Ignored and counted in the record
Abort while a scope drains into a stalled     Granted bursts complete, no further beat is
port                                          taken, record ABORTED after their responses
Abort and the last beat of a scope or histo   ABORTED if the abort reaches the unit in the
                                              cycle in which the DMA takes that beat or
                                              earlier, else DONE
Abort while an average correlates             Calculation stops, nothing more is written,
                                              record ABORTED
============================================= ==================================================
