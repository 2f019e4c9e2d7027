=====================================================
Reuss-FHC Transmit-Window Scheduler Specification
=====================================================

1 Overview
==========

The transmit-window scheduler keeps the air-interface time of a cell and
releases section requests in their transmit windows. The time is aligned to
the SoC's PTP clock by a one-pulse-per-second input (``pps``) and the TAI
seconds value of that pulse. Software writes requests ahead of time, each
naming a target symbol and a window class. A request is held in the queue of
its class until the window of that class opens for its symbol, and is then
presented on the release stream. A request whose window has closed is late,
and is dropped or sent with a late flag as its class is configured.

The block is independent of the compression engine. When its release stream
is connected to the engine's descriptor port, bits 95:0 of each released beat
are the engine's section descriptor, and the release times pace the engine.

The block has one clock, ``clk`` (368.64 MHz, frequency-locked to the PTP
clock outside the block), and one asynchronous active-low reset, ``rst_n``,
which the integrator releases synchronously to ``clk``. The ``pps`` input is
asynchronous. The block is built from the top ``fhc_txw_top`` and the file
list ``rtl/fhc_txw.f``, and is configured by one parameter, ``CFG``, of type
``fhc_txw_cfg_t`` from ``fhc_txw_pkg``.

2 Ports
=======

2.1 Clock, reset, time reference and interrupt
----------------------------------------------

The global signals are listed below.

=============  =====  =====  ===============================================
Signal         Dir    Width  Description
=============  =====  =====  ===============================================
clk            in     1      Clock
rst_n          in     1      Asynchronous reset, active low
pps            in     1      One pulse per second, asynchronous, rising edge
tai_seconds    in     32     TAI seconds of the latest PPS edge, low bits
irq            out    1      Interrupt, active high level
=============  =====  =====  ===============================================

``pps`` must stay high for at least two ``clk`` cycles, and low for at least
two before each rising edge. ``tai_seconds`` is sampled once for each PPS
edge, in the cycle in which the edge is detected (Section 4.1). The
integrator must hold it stable from 4 cycles before the PPS rising edge to 8
cycles after it. Only the low 10 bits are used.

2.2 Request stream
------------------

Requests arrive on an AXI4-Stream slave, one request a beat. There is no
TLAST, TKEEP or TUSER.

==================  =====  =====  ==========================================
Signal              Dir    Width  Description
==================  =====  =====  ==========================================
s_axis_req_tvalid   in     1      Request valid
s_axis_req_tready   out    1      Request accepted when high with TVALID
s_axis_req_tdata    in     128    Request (Section 3.1)
==================  =====  =====  ==========================================

2.3 Release stream
------------------

Released requests leave on an AXI4-Stream master. TDATA is the request exactly
as it was received.

==================  =====  =====  ==========================================
Signal              Dir    Width  Description
==================  =====  =====  ==========================================
m_axis_rel_tvalid   out    1      Released request valid
m_axis_rel_tready   in     1      Beat taken when high with TVALID
m_axis_rel_tdata    out    128    Request, as received
m_axis_rel_tuser    out    1      Late flag (Section 5.3)
==================  =====  =====  ==========================================

2.4 Time outputs
----------------

The time outputs are registered and show the air-interface time of the
current cycle. Each is driven straight from a flop, so it can be sampled in
another clock domain without a glitch. They are meaningful only while
``time_valid`` is high.

==============  =====  =====  ==============================================
Signal          Dir    Width  Description
==============  =====  =====  ==============================================
sym_tick        out    1      High in the first cycle of every symbol while
                              ``time_valid`` is high
time_valid      out    1      STATUS.LOCKED
time_frame      out    10     Frame number, 0 to ``sfn_frames`` - 1
time_subframe   out    4      Subframe, 0 to 9
time_slot       out    1      Slot within the subframe, 0 or 1
time_symbol     out    4      Symbol within the slot, 0 to 13
==============  =====  =====  ==============================================

2.5 APB4
--------

The APB4 slave has 32-bit data and a 12-bit byte address, and runs on
``clk``. Its signals are listed below.

===============  =====  =====  =============================================
Signal           Dir    Width  Description
===============  =====  =====  =============================================
apb_psel         in     1      Select
apb_penable      in     1      Access phase
apb_pwrite       in     1      Write when high
apb_paddr        in     12     Byte address, bits 1:0 ignored
apb_pwdata       in     32     Write data
apb_pstrb        in     4      Byte strobes for writes
apb_pprot        in     3      Accepted and ignored
apb_prdata       out    32     Read data
apb_pready       out    1      Access complete
apb_pslverr      out    1      Error on unmapped addresses
===============  =====  =====  =============================================

Writes complete with zero wait states. Reads complete with one wait state, so
PREADY is low in the first cycle of a read's access phase and high in the
second. A master must wait for PREADY in every case. A write updates only
the bytes whose PSTRB bit is set. An access to an unmapped address completes
with PSLVERR set, returns zero on a read and changes nothing. A write to a
read-only register is ignored without an error.

A write takes effect at the end of its access phase. Its effect is first
seen in the cycle after the access phase, called the write's effect cycle
below.

3 Requests
==========

3.1 Request layout
------------------

The request fields are listed below. The reserved bits are carried to the
release stream unchanged and are otherwise ignored.

=========  ===========  ====================================================
Bits       Field        Description
=========  ===========  ====================================================
95:0       payload      Opaque, the engine's section descriptor when chained
105:96     frame        Target frame
109:106    subframe     Target subframe
111:110    slot         Target slot within the subframe
115:112    symbol       Target symbol within the slot
117:116    class        Window class
127:118    reserved
=========  ===========  ====================================================

3.2 Validity
------------

A request is invalid when any of the following holds: frame is not below
``sfn_frames``, subframe is above 9, slot is above 1, symbol is above 13,
class is not below ``num_classes``, or CLASS_CFG.ENABLE of its class is
clear. An invalid request is dropped, counted in DROP_INVALID and sets
STATUS.INVALID. Validity is decided before anything else, so an invalid
request is counted as invalid whatever else happens to it.

3.3 Target and window times
---------------------------

A valid request's target time is

   t = frame x F + subframe x 2S + slot x S + SYMBOL_START[symbol],

where F is the frame length, S the slot length and SYMBOL_START the start
cycle of each symbol within a slot (Section 4.2). The window of class c
opens at (t - OPEN_ADVANCE[c]) mod P and closes at (t - CLOSE_ADVANCE[c])
mod P, where P is the SFN period. The window includes both its open and its
close cycle. A class whose OPEN_ADVANCE is below its CLOSE_ADVANCE has an
empty window, and every request of it is late.

Both advances must be below P/2. They are read when a request is taken into
its class queue. Software must not change a class's advances or enable while
requests of that class are in the intake, because such a request may see
either the old or the new value.

3.4 Acceptance
--------------

Every request transferred on the request stream is classified in transfer
order, by the first rule below that applies:

1. It is invalid (Section 3.2): counted in DROP_INVALID.
2. STATUS.LOCKED is clear in its transfer cycle: counted in DROP_UNLOCKED,
   and STATUS.UNLOCKED is set.
3. Its target time is earlier than the target time of the previous accepted
   request of its class: counted in DROP_ORDER, and STATUS.ORDER is set.
   Target a is earlier than target b when (b - a) mod P lies in 1 to
   P/2 - 1. Equal targets are in order. The previous accepted request is the
   latest request of the class that was accepted, by this rule, after the
   last flush cycle (Section 5.5) before the new request's own transfer, so
   the first request of a class after a flush or a reset is never dropped
   for order.
4. Otherwise it is accepted into the queue of its class.

Every accepted request ends in exactly one of the four counters of its class:
RELEASED, RELEASED_LATE, DROPPED_LATE or FLUSHED.

3.5 Queues and stalls
---------------------

Each class has a queue of ``queue_depth`` requests (64 by default). The
request stream stalls (TREADY low) while the queue of the request at the
head of the intake is full, and requests of every class wait behind it. At
least ``queue_depth`` requests of one class are accepted before the stream
stalls, and at most ``queue_depth`` + 4. Software should write requests in
the order of their window opening and can read each queue's fill in
LEVEL[c]. The intake takes one request a cycle while no queue is full.

4 Air-interface time
====================

4.1 PPS alignment
-----------------

The ``pps`` input passes a synchronizer of ``sync_stages`` flops and an edge
detector. Let edge E be the first rising edge of ``clk`` at which the first
synchronizer flop samples ``pps`` high after having sampled it low. A PPS
that is already high when reset ends is not an edge: the detector reports
its next rising edge only after it has been seen low.

The alignment cycle of edge E is the cycle that starts at clock edge
E + PPS_LATENCY + PPS_DELAY, where PPS_LATENCY is 6 for the default two
synchronizer stages (and 4 + ``sync_stages`` in general) and PPS_DELAY is the
register. ``tai_seconds`` is sampled at edge E + ``sync_stages``. Because
``pps`` is asynchronous, edge E itself is uncertain by one cycle.

At the alignment cycle the timer is loaded, or compared (Section 4.3), with
the start of frame

   N = (S x ``frames_per_second`` + FRAME_OFFSET) mod ``sfn_frames``,

where S is the sampled seconds value. In a loaded alignment cycle the time
outputs show frame N, subframe 0, slot 0 and symbol 0, ``sym_tick`` is high,
and the linear time is N x F.

A PPS edge detected while an earlier one is still counting down its
PPS_DELAY restarts the countdown, and only the later edge aligns. PPS_DELAY
must therefore be below one second less PPS_LATENCY. A later edge restarts
the countdown when its clock edge E + ``sync_stages`` is at or before the
clock edge that starts the earlier edge's alignment cycle.

The guarded cycles of edge E run from 4 cycles before edge E to the
alignment cycle of E, placed with the PPS_DELAY in force before the write. A
write of PPS_DELAY, FRAME_OFFSET or PPS_TOLERANCE whose effect cycle falls in
the guarded cycles is applied to the alignment of E with either its old or
its new value, and the whole outcome of that alignment (time outputs, LOCKED,
PPS_ERROR and TIME_JUMP) follows that one value. HOLDOVER and MISSING_PPS
follow Section 4.4 alone, so at an edge that ends a holdover a
PPS_TOLERANCE write can apply to the holdover cycle and not to the
alignment, or the other way round. Every later edge uses the
new value. A write whose effect cycle comes before the guarded cycles applies
to edge E, and one whose effect cycle comes after them applies from the next
edge on.

4.2 Time counters
-----------------

The timer advances two views of the same time every cycle: the hierarchical
time (cycle within symbol, symbol, slot, subframe and frame) and the linear
time ``now``, from 0 to P - 1, which wraps at P. The periods in cycles for
the default configuration are listed below. Every figure follows from the
configuration fields ``sym0_cycles``, ``sym_cycles``, ``frames_per_second``
and ``sfn_frames``.

==========================  ===============================  ==============
Period                      Rule                             Default cycles
==========================  ===============================  ==============
Symbol 0 of a slot          ``sym0_cycles``                  13,344
Symbols 1 to 13             ``sym_cycles``                   13,152
Slot S                      sym0 + 13 x sym                  184,320
Subframe                    2 S                              368,640
Frame F                     20 S                             3,686,400
Second                      F x ``frames_per_second``        368,640,000
SFN period P                F x ``sfn_frames``               3,774,873,600
==========================  ===============================  ==============

SYMBOL_START[0] is 0 and SYMBOL_START[k] is sym0 + (k - 1) x sym for k from
1 to 13. ``sym_tick`` is high in every cycle whose cycle within symbol is 0,
while STATUS.LOCKED is set.

The test configuration used for PPS, holdover and wrap cases has
``sym0_cycles`` 20, ``sym_cycles`` 16, ``frames_per_second`` 4 and
``sfn_frames`` 16, which gives S = 228, F = 4,560, a second of 18,240 cycles
and P = 72,960.

4.3 Lock and phase error
------------------------

STATUS.LOCKED is clear after reset. The first alignment cycle after reset,
or after a CTRL.RESYNC write, loads the timer, sets LOCKED and writes 0 to
PPS_ERROR. The timer runs whatever CTRL.ENABLE is.

At every later alignment cycle the linear time that the timer would show in
that cycle without a load, n, is compared with the value to be loaded,
N x F. The phase error is d = (n - N x F) mod P, taken as a signed value in
-P/2 to P/2 - 1, and is written to PPS_ERROR as a 32-bit two's complement
number. Frame fields are never compared.

* When the magnitude of d is at most PPS_TOLERANCE, the timer is not
  loaded and nothing else happens. This absorbs the one-cycle uncertainty of the asynchronous
  edge without repeating or skipping a cycle of air time.
* When the magnitude of d is above PPS_TOLERANCE, the alignment cycle is a
  time jump: the timer is loaded, the TIME_JUMP event is raised, and the alignment cycle
  is a flush cycle (Section 5.5).

4.4 Holdover
------------

While LOCKED is set, the timer counts the cycles since the last alignment
cycle. When no alignment cycle has come within one second plus
PPS_TOLERANCE of the last one, HOLDOVER is set in the cycle that starts one
second plus PPS_TOLERANCE plus one cycle after the last alignment cycle (the
holdover cycle), and the MISSING_PPS event is raised in it. The decision in
a cycle c uses the PPS_TOLERANCE in force in cycle c - 2, so the holdover
cycle is the first cycle c whose distance from the last alignment cycle
exceeds one second plus that value. A write that lowers PPS_TOLERANCE
below the time already passed therefore sets HOLDOVER in the second cycle
after its effect cycle, and a write that raises it after the holdover cycle
leaves HOLDOVER set. The timer keeps counting and releases
go on. The next alignment cycle clears HOLDOVER and is compared as usual.
MISSING_PPS is raised once for each entry into holdover. An alignment cycle
that falls in the cycle in which HOLDOVER would be set wins, so HOLDOVER
stays clear and MISSING_PPS is not raised.

4.5 Resynchronization
---------------------

A write of 1 to CTRL.RESYNC clears LOCKED and HOLDOVER in its effect cycle,
which is also a flush cycle (Section 5.5). The next alignment cycle loads the
timer and sets LOCKED again. A RESYNC whose effect cycle is an alignment
cycle wins over it: LOCKED reads 0, no phase error or event is reported, and
the next alignment cycle locks. While LOCKED is clear nothing is released,
``time_valid`` and ``sym_tick`` are low, and every request transferred is
dropped as unlocked (Section 3.4).

5 Release
=========

5.1 Windows
-----------

In the rules below ``now`` is the linear time of the cycle in question. A
time x has been reached when (now - x) mod P is below P/2, and has passed
when it has been reached and now is not x. A request whose window opens
more than P/2 ahead therefore looks late.

A request at the head of its class queue is:

* eligible when LOCKED and CTRL.ENABLE are set, its open time has been
  reached and its close time has not passed;
* late when LOCKED is set and its close time has passed.

5.2 Presentation
----------------

A request is presented when it first appears on the release stream with
TVALID high. It stays there, with TDATA and TUSER stable, until TREADY is
high. At most one request is presented at a time, and a new one can be
presented in the cycle after a handshake, so the stream can carry one
request every cycle.

The rules of presentation are:

1. Never early. A request is never presented in a cycle in which its open
   time has not been reached or LOCKED is clear, nor in any cycle after the
   effect cycle of a write that clears CTRL.ENABLE until ENABLE is set
   again. A request chosen in the cycle before may be presented in a flush
   cycle or in the effect cycle of a write that clears ENABLE, and then
   completes (Sections 5.4 and 5.5). This holds also when a time jump in
   that cycle puts its open time ahead, and its late flag then follows the
   time before or after the jump.
2. On time. A request that is presented in a cycle in which its close time
   has not passed is presented with TUSER 0 and counted in RELEASED when it
   is taken.
3. Exactly at the opening. A request rises on TVALID in exactly the cycle in
   which ``now`` equals its open time when all of the following hold: it was
   transferred at least 16 cycles before that cycle, every earlier request of
   its class was presented or dropped at least 16 cycles before that cycle,
   no other request is presented or eligible in that cycle or in the 16
   cycles before it, LOCKED and CTRL.ENABLE have been set throughout those
   16 cycles, and TREADY of the request stream has not been low since its
   transfer (Section 3.5).
4. Order. Within a class, requests are presented in acceptance order, less
   those dropped or flushed. Across classes, among eligible heads the one with
   the earliest close time goes first, with ties to the lower class number.
   Close time a is earlier than close time b when (b - a) mod P lies in
   1 to P/2 - 1, so a late head ranks before every on-time head and late heads
   rank oldest first. When the close times of the eligible heads spread over
   more than P/2, so that none ranks first, the lowest class goes first.
5. No idle output. While TREADY is high and some eligible request waits, a
   request is presented in at least one of every 4 consecutive cycles. While
   eligible heads of one class wait back to back, the stream carries one
   request a cycle.
6. Late entry. A request whose window is already open when it is accepted,
   with its class queue empty, no other request eligible, the stream empty
   and the request stream not stalled by a full queue, is presented within
   8 cycles of its transfer.

5.3 Late requests
-----------------

A request is late when its close time has passed in the cycle in which it is
presented, or while it is at the head of its class queue. Lateness is
decided when a request is presented and never again, because a beat cannot
be withdrawn.

* CLASS_CFG.LATE_SEND set and CTRL.ENABLE set: the late request is presented
  with TUSER 1 and counted in RELEASED_LATE when it is taken.
* CLASS_CFG.LATE_SEND clear, or CTRL.ENABLE clear: the late request is
  removed without output and counted in DROPPED_LATE. A request of such a
  class is never presented with TUSER 1. A head is removed as soon as it can
  no longer be presented on time, which may be in its close cycle.

A late request of a LATE_SEND class is still never presented before its open
time, so a request with an empty window waits for its open time and then
leaves flagged late.

Late heads are handled whenever LOCKED is set, whatever CTRL.ENABLE and
TREADY are, so a late head never blocks its class. Every late request, sent
or dropped, sets STATUS.LATE.

5.4 Enable
----------

CTRL.ENABLE clear stops presentation but not intake. A write that clears it
lets a request presented in its effect cycle or before complete, and
presents no other request after that cycle. While it is clear, heads whose
close time passes are dropped late. A write that sets it makes heads
eligible again from its effect cycle, and the first request is presented
within 4 cycles of it when an eligible request waits.

5.5 Flush
---------

A flush cycle is the effect cycle of a CTRL.FLUSH or CTRL.RESYNC write, or
the alignment cycle of a time jump. In a flush cycle every accepted request
that was transferred before the flush cycle and has not yet been presented
is removed and counted in FLUSHED of its class. A request presented in the
flush cycle or before completes as usual. A request transferred in the flush
cycle or later is not affected, and is classified against the forgotten
order (Section 3.4). The requests removed by one flush are all counted
within 8 cycles of the flush cycle, in FLUSHED or, for those not yet
classified, in the counter of their classification.

6 Registers
===========

6.1 Map
-------

The register map is listed below. Addresses are byte offsets, and n is the
class number, 0 to ``num_classes`` - 1.

==========  ================  ======  =====================================
Offset      Name              Access  Description
==========  ================  ======  =====================================
0x000       ID                RO      0x54585731
0x004       VERSION           RO      0x00010000
0x008       CTRL              RW      Control
0x00C       STATUS            RO/W1C  Lock, idle and sticky event bits
0x010       IRQ_ENABLE        RW      Interrupt enable per event bit
0x014       PPS_DELAY         RW      Cycles from PPS edge to alignment
0x018       FRAME_OFFSET      RW      Frame number offset
0x01C       PPS_TOLERANCE     RW      Largest phase error that is absorbed
0x020       PPS_ERROR         RO      Phase error of the last alignment
0x024       TIME_LO           RO      Time snapshot, hierarchical fields
0x028       TIME_HI           RO      Time snapshot, linear time
0x02C       INFO              RO      Number of classes and queue depth
0x030       DROP_INVALID      RO      Invalid requests
0x034       DROP_ORDER        RO      Requests dropped out of order
0x038       DROP_UNLOCKED     RO      Requests dropped while unlocked
0x100+32n   OPEN_ADVANCE[n]   RW      Window open advance, cycles
0x104+32n   CLOSE_ADVANCE[n]  RW      Window close advance, cycles
0x108+32n   CLASS_CFG[n]      RW      Class enable and late policy
0x10C+32n   LEVEL[n]          RO      Requests in the class queue
0x110+32n   RELEASED[n]       RO      Requests released on time
0x114+32n   RELEASED_LATE[n]  RO      Requests released late
0x118+32n   DROPPED_LATE[n]   RO      Requests dropped late
0x11C+32n   FLUSHED[n]        RO      Requests flushed
==========  ================  ======  =====================================

Every other address in 0x000 to 0xFFF is unmapped, including the class
registers of classes at or above ``num_classes``.

6.2 Fields
----------

The fields of the read-write and status registers are listed below. Bits not
listed read as zero and ignore writes. Reset values named after a
configuration field take that field's value.

=============  =====  ==============  ====================  ====================
Register       Bits   Field           Reset                 Description
=============  =====  ==============  ====================  ====================
CTRL           0      ENABLE          ``enable_reset``      Releases allowed
CTRL           1      RESYNC          0                     Write 1 to drop lock
                                                            and flush; reads 0
CTRL           2      FLUSH           0                     Write 1 to flush;
                                                            reads 0
CTRL           3      STATS_CLEAR     0                     Write 1 to clear all
                                                            counters; reads 0
STATUS         0      LOCKED          0                     Timer aligned
STATUS         1      HOLDOVER        0                     PPS missing
STATUS         2      IDLE            1                     Nothing held
STATUS         8      INVALID         0                     Sticky, W1C
STATUS         9      ORDER           0                     Sticky, W1C
STATUS         10     UNLOCKED        0                     Sticky, W1C
STATUS         11     LATE            0                     Sticky, W1C
STATUS         12     TIME_JUMP       0                     Sticky, W1C
STATUS         13     MISSING_PPS     0                     Sticky, W1C
IRQ_ENABLE     13:8   ENABLE          0                     Enables of STATUS
                                                            bits 13:8
PPS_DELAY      31:0   DELAY           ``pps_delay_reset``   Cycles
FRAME_OFFSET   9:0    OFFSET          ``frame_offset_       Frames
                                      reset``
PPS_TOLERANCE  31:0   TOLERANCE       ``pps_tolerance_      Cycles
                                      reset``
PPS_ERROR      31:0   ERROR           0                     Signed cycles
INFO           7:0    CLASSES         ``num_classes``
INFO           23:8   DEPTH           ``queue_depth``
OPEN_ADVANCE   31:0   ADVANCE         ``open_advance_       Cycles, below P/2
                                      reset``
CLOSE_ADVANCE  31:0   ADVANCE         ``close_advance_      Cycles, below P/2
                                      reset``
CLASS_CFG      0      ENABLE          ``class_enable_       Class accepts
                                      reset``               requests
CLASS_CFG      1      LATE_SEND       0                     Send late requests
                                                            flagged
=============  =====  ==============  ====================  ====================

A sticky STATUS bit reads 1 from the cycle after the event that sets it, so
the event of an alignment cycle (TIME_JUMP) or of the holdover cycle
(MISSING_PPS) shows one cycle after that cycle. The irq output is high while
any STATUS bit from 8 to 13 and its IRQ_ENABLE bit are both set. STATUS.IDLE is 1 when the intake (including its input
buffer), every class queue, the release pipeline and the release stream's
output register are empty.

6.3 Time snapshot
-----------------

A read of TIME_LO captures the time of the first cycle of its access phase
into both TIME_LO and TIME_HI, and returns the TIME_LO part. A read of
TIME_HI returns the captured linear time and captures nothing. TIME_LO holds
the frame in bits 9:0, the subframe in bits 13:10, the slot in bit 14, the
symbol in bits 19:16 and LOCKED in bit 31. TIME_HI holds ``now``, and
reads 0 until the first capture after reset.

6.4 Counters
------------

The counters are 32 bits and wrap. Writing 1 to CTRL.STATS_CLEAR sets every
counter to zero at the end of its access phase, so changes in the access
cycle are lost and changes from the effect cycle on are counted. Sticky
status bits are not affected. Where requests meet on
one counter the outcome is:

* A read in the cycle in which the counter changes returns either the old or
  the new value; the order is free.
* A clear in the same cycle as a change wins: the counter reads 0
  afterwards.
* Changes of one counter in one cycle add up. A flush adds the number of
  requests that it removes from a class to that class's FLUSHED at once.

A sticky bit that is set by an event in the same cycle as a write 1 to clear
it stays set. LOCKED, HOLDOVER, IDLE and LEVEL[n] read their value in the
first cycle of the read's access phase. LEVEL[n] is 16 bits wide and
counts the requests of class n held in its queue. A request enters the
count within 4 cycles of its transfer, or of the end of a stall that holds
it in the intake (Section 3.5), and leaves it at most 4 cycles before it is
presented or removed.

7 Reset
=======

While rst_n is low, s_axis_req_tready, m_axis_rel_tvalid, ``sym_tick``,
``time_valid`` and ``irq`` are low. A reset discards every request in the
block, including a beat on the release stream, which is cut off. Because the
reset is the ARESETn of both streams, their peers are reset with the block.
Registers, counters, the timer and the lock return to their reset values,
and the PPS edge detector starts from the rule of Section 4.1.

After rst_n is released, s_axis_req_tready is high from the first rising
edge of ``clk``. An APB access may start in the first cycle after the
release.

8 Limits
========

The configuration fields are checked at elaboration. ``num_classes`` is 1
to 4, ``queue_depth`` is 4 to 255 and must be 64 in a build with
register-file macros (``FHC_RAM_MACROS``), ``sfn_frames`` is a power of two
up to 1,024, P must be below 2^32, and ``sync_stages`` is at least 2.

The limits that software must keep are listed below. The block does not
check them.

=========================================  ===================================
Limit                                      Rule
=========================================  ===================================
OPEN_ADVANCE, CLOSE_ADVANCE                Below P/2
PPS_DELAY                                  Below one second less PPS_LATENCY
Class advances and enable                  Unchanged while requests of the
                                           class are in the intake
Window open time                           Less than P/2 ahead of ``now``
TREADY low                                 Less than P/2 at a time while a
                                           LATE_SEND class holds requests
=========================================  ===================================
