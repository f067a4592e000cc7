Egress scheduler interface specification
========================================

The egress scheduler decides, for every egress port of the switch, which virtual
channel (VC) sends the next frame. Each VC of a port has a gate that opens and closes on
a repeating schedule of the time of day, as Dornoch-DPLL shows it on its time bus, so
that time-critical traffic gets reserved windows and nothing else runs into them. Among
the VCs whose gates are open, the highest priority wins and equal priorities take turns.
A frame is only granted if it ends before its gate closes. The block runs on the same
600 MHz clock as Dornoch-DPLL (dnd_egress_top, file list rtl/egress/dnd_egress.f).

This page specifies what is seen at the ports and registers, fully enough to verify the
block from it. Where two requests can meet on one resource it gives the outcome.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - range
     - shipped
   * - NUM_PORTS
     - power of two, 2 to 8
     - 8
   * - NUM_VCS
     - power of two, 2 to 8
     - 8
   * - LIST_DEPTH
     - power of two, 4 to 64
     - 64

Ports
-----

Every port of the table is sampled or driven on the rising edge of clk. The per-port
and per-VC signals are packed arrays indexed by port, then VC.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - clk
     - in
     - 1
     - 600 MHz clock
   * - rst_n
     - in
     - 1
     - reset, asynchronous assertion, see Reset
   * - time_valid, time_sec, time_ns
     - in
     - 1, 48, 32
     - time bus of Dornoch-DPLL (seconds, nanoseconds 0 to 10^9 - 1)
   * - head_valid[p][v]
     - in
     - 1
     - VC v of port p has a head frame
   * - head_len[p][v]
     - in
     - 9
     - length of the head frame in bytes, 1 to 256
   * - next_valid[p][v], next_len[p][v]
     - in
     - 1, 9
     - the queue holds a second frame, and its length
   * - grant_valid[p], grant_vc[p], grant_drop[p]
     - out
     - 1, 3, 1
     - grant of the head of VC grant_vc, or with grant_drop a drop of it
   * - link_ready[p]
     - in
     - 1
     - the link of port p can start a frame in this cycle
   * - link_done[p]
     - in
     - 1
     - the link has finished the oldest frame in flight
   * - link_rate[p]
     - in
     - 2
     - selects one of the port's four byte times
   * - gate_mask[p][v]
     - out
     - 1
     - the gate of VC v is open
   * - s_axi_*
     - in/out
     -
     - AXI4-Lite slave, 14-bit address, 32-bit data
   * - irq
     - out
     - 1
     - interrupt, high while an enabled cause is set

Time
----

The time front end registers the time inputs and classifies every cycle's value, which
we call a sample. The advance of a sample is its nanoseconds less those of the sample
before, modulo 10^9. A sample is a jump when its time_valid is low, when the sample
before had time_valid low, when its nanoseconds are 10^9 or more, or when its advance is
above 7. Every other sample is ordinary motion, including the small steps that
Dornoch-DPLL applies. At 600 MHz the advance is normally 1 or 2. A step of whole seconds
leaves the nanoseconds alone and is ordinary motion too, because every position below
depends on the nanoseconds only.

Cycles and grids
~~~~~~~~~~~~~~~~

A list runs on a cycle of C nanoseconds, where C divides 10^9 and lies from 1,000
(1 µs) to 10^9 (1 s), for example 125 µs, 1 ms or 15.625 ms. Every second then holds a
whole number of cycles. The cycle starts are the times whose nanoseconds are congruent
to the phase P modulo C (0 ≤ P < C). We call these times the grid of the list, and a
grid start is crossed by the first sample at or past it. A time t is at or past a time
u when the nanoseconds of t less those of u, modulo 10^9, are 0 to 7 and no earlier
sample had crossed u. With the seconds the order is the usual one.

The block never searches a list for the entry that covers an arbitrary time. A port
learns where it is on a grid by an anchor: for a sample a it computes the remainder r
of (ns_a - P) mod C in the shared remainder unit, so ns_a - r is the cycle start at or
before a. The anchor is done when the port has found the first grid start, ns_a - r + jC
for j ≥ 1, that lies at least 32 ns ahead of the sample current at that moment. The
remainder unit serves the anchors and the commit checks of all ports one at a time in
round-robin order, and each request takes at most 40 cycles. Anchors therefore finish
within 2·NUM_PORTS·40 cycles of the request that starts them.

Gate control lists
------------------

Each port has two banks of LIST_DEPTH entries. Software edits one (the edit bank) while
the other runs (the running bank), and each bank has its own cycle time C, phase P, list
length N (1 to LIST_DEPTH) and run unit. An entry is 32 bits:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 31:24
     - gate mask, bit v opens VC v (bits at and above NUM_VCS are ignored)
   * - 23:0
     - interval in ns

Entry 0 starts at the cycle start, and every entry starts where the one before ends.
The sequencer needs the entry after next in hand before the next entry starts, so an
interval below MIN_INTERVAL = 32 ns is lengthened to 32 ns. The list as it runs (the
effective list) follows from the entries in this order, with S_0 = 0 and
I'_k = max(I_k, 32):

* entry k is the last entry if k = N - 1, or if S_k + I'_k ≥ C (it is cut at the cycle
  end and the entries after it are skipped);
* otherwise, if C - (S_k + I'_k) < 32, entry k is the last entry too: the entry after it
  would be cut below 32 ns, so it is not started and entry k runs on;
* otherwise entry k + 1 starts at S_{k+1} = S_k + I'_k.

The last entry always ends at the cycle end, so it is held when the list is shorter
than the cycle and cut when it is longer. Its effective interval is J_last = C - S_last,
and every other started entry has J_k = I'_k. Each started entry lengthened to 32 ns and each
entry that is not started because of the 32 ns rule counts as a short interval. The last
entry counts too when its own interval is below 32 ns, although it runs to the cycle end.
For example, with C = 1,000 and eight entries of 130 ns, entry 7 is cut to 90 ns. With 40
entries of 32 and 39 ns alternating, entry 28 would start at 994 ns with 6 ns left, so
entry 27 runs to the cycle end (45 ns) and one short interval counts.

Run table
~~~~~~~~~

When a bank is committed, a pass over it writes its run table. For every started entry
k and VC v, the run is the time that v stays open from the start of entry k, through the
entries that follow and across the cycle end into entry 0 of the same list:

* run(k, v) = 0 if v is closed in entry k;
* run(k, v) = J_k + run(k + 1, v) otherwise, where the entry after the last is entry 0.

A VC that is open in every started entry has an endless run. Runs are stored in units of
2^RUN_SHIFT ns (RUN_SHIFT 0 to 15, a bank parameter), rounded down and saturated at 255
units, and an endless run is stored as 255. Software picks the unit so that 255 units
cover the longest frame of the port. The pass also keeps, for each VC, the longest run
of the bank, the largest stored run(k, v) over all started entries k.

Port modes
----------

.. list-table::
   :header-rows: 1

   * - mode (STATUS.MODE)
     - gate mask
     - grants
   * - DISABLED (0)
     - all open
     - no fit check
   * - IDLE (1), enabled with no list
     - all open
     - no fit check
   * - FIRST (2), first list pending
     - all open
     - windows end at the first list's start
   * - RUNNING (3)
     - the current entry's mask
     - windows of the running list
   * - SAFE_ANCHOR (4)
     - SAFE_MASK
     - none
   * - SAFE_READY (5)
     - SAFE_MASK
     - windows end at the next list start

A port leaves reset DISABLED. Setting CTRL.ENABLE makes it IDLE. Clearing CTRL.ENABLE
makes it DISABLED from any mode, ends the running list and cancels any commit in check
or pending. The banks and their parameters keep their contents.

Gate latency
~~~~~~~~~~~~

Every gate change that the time causes appears at gate_mask exactly L = 4 cycles after
the sample that causes it: an entry start, a cycle start, a swap, a resumption and the
change to SAFE_MASK on a jump. So if the time inputs first show a value at or past an
entry's start in cycle t, gate_mask shows that entry's mask in cycle t + 4. Software
that wants the gates at the line to change at the scheduled time folds L and the link's
own latency into the phase. A gate change caused by a write to CTRL.ENABLE appears
within four cycles of the write's bvalid.

Schedule changes
----------------

Software writes the edit bank's entries and its parameters (EDIT_CYCLE, EDIT_PHASE,
EDIT_LENGTH, EDIT_SHIFT) and the change time (CHANGE_SEC_LO, CHANGE_SEC_HI,
CHANGE_NS), then sets CTRL.COMMIT. A commit goes through these steps:

1. Check. The commit is refused if C is below 1,000 or above 10^9, if P ≥ C, if N is 0
   or above LIST_DEPTH, or if 10^9 mod C is not 0 (computed in the remainder unit).
   A refused commit counts in REFUSED, sets the REFUSED cause, and leaves the running
   list, the mode and both banks as they were.
2. Commit pass. The pass reads the edit bank and writes its run table and longest runs
   (about 200 cycles). It counts the short intervals that it finds in SHORT and sets the
   SHORT cause if there is any.
3. Pending. The port anchors a second grid, the pending grid, on the edit bank's C and
   P, tracks it beside the running one and fetches the pending list's first entries.

STATUS.CHECKING is high during steps 1 and 2 and STATUS.PENDING from step 3 until the
swap. From the COMMIT write until the commit is refused, swapped in or cancelled, writes
to the edit bank's entries, to its parameters and to the change time get SLVERR and
change nothing.

The swap happens at the first sample that crosses a pending-grid start G, with G in
seconds and nanoseconds at or past the change time. The seconds of G are those of the
crossing sample, less one if the sample's nanoseconds are below G's. In that sample the
edit bank becomes the running bank, its list starts at entry 0, SWAPS counts one and the
SWAP cause is set. The old running bank becomes the edit bank. A change time already
past when the pending grid is anchored takes effect at the next pending-grid start. The
first commit on an IDLE port works the same way: the port is FIRST until the swap, which
starts its first list. So a list only ever starts at a cycle start of its own grid.

CTRL.CANCEL ends a commit in check or pending. The edit bank keeps its contents and is
writable again, and a cancel with no commit in check or pending changes nothing. A COMMIT
write is refused with SLVERR while a commit is in check or pending, unless the same write
also sets CANCEL, in which case the cancel is applied first and the commit then starts
afresh. A COMMIT on a DISABLED port gets SLVERR.

The registers see a swap three cycles after the cycle t in which the time inputs show its
crossing sample. A CANCEL, alone or with COMMIT, acts before the swap when its bvalid
rises in cycle t + 2 or earlier, and a write that clears ENABLE when its bvalid rises in
t + 3 or earlier. The swap then does not happen. After that the swap has happened. The lock of the swapped commit
holds through t + 5. A write to a locked register or to a list entry with its bvalid up
to t + 5 gets SLVERR, and from t + 6 the locked registers and the new edit bank take
writes.

Jumps
-----

A port with a running or pending list goes to SAFE_ANCHOR on a jump sample. It shows
SAFE_MASK at gate_mask L cycles after the first jump sample and grants nothing. Once the
jump samples end, it anchors each of its grids (running and pending) again, and every
further jump restarts those anchors. JUMPS counts one and the JUMP cause is set for each
run of consecutive jump samples. A port that is DISABLED or IDLE ignores jumps.

When its anchors are done the port is SAFE_READY. It still shows SAFE_MASK, and it
grants with the fit check against the next list start. The running list then resumes at
entry 0 at the first grid start that its anchor found (the resumption), or the pending
list starts at its swap if that comes first. A port that was FIRST before the jump has no
running list, so it stays SAFE_READY until its swap. A jump sample never crosses an
entry, never resumes a list and never swaps.

Each grid is tracked again as soon as its own anchor is done. A resumption or a swap that
comes while the other grid is still being anchored therefore starts the list from
SAFE_ANCHOR, and the other anchor goes on in RUNNING. A commit that becomes pending in
SAFE_ANCHOR adds its anchor to those the port waits for, and one that becomes pending in
SAFE_READY leaves the port SAFE_READY.

Frame selection
---------------

Queues and links
~~~~~~~~~~~~~~~~

Each VC queue shows its head frame with head_valid and head_len. head_valid stays high
until the head is granted or dropped, and head_len does not change under it. When the
queue holds a second frame it shows next_valid and next_len, so that the selector has
the next duration ready when the head is taken. A grant (grant_valid high, grant_drop
low) is given only in a cycle in which link_ready is high, and the head of VC grant_vc
and the link both take it in that cycle. grant_valid may depend on link_ready and
head_valid of the same cycle. A drop (grant_valid and grant_drop high) is taken by the
queue alone, whatever link_ready shows. There is at most one grant or drop per port and
cycle, and the selector can grant in consecutive cycles, also the same VC.

The link starts every granted frame within a fixed latency, which software folds into
the overhead, and raises link_done once per frame, in grant order. At most four frames
are granted and not yet done; the selector grants nothing while four are in flight.

Durations and windows
~~~~~~~~~~~~~~~~~~~~~

The duration of a frame is its length times the byte time plus the overhead. The byte
time is one of the port's four BYTE_TIME registers, selected by link_rate, in ns per
byte with 8 fraction bits, so that a link that loses lanes can slow its schedule at
once. The overhead is whole ns. Durations are kept exactly, in units of 1/256 ns. A write
to BYTE_TIME or OVERHEAD applies to every grant and drop from the fifth cycle after its
bvalid, and a write to VC_PRIORITY from the second. Grants and drops before that may
still use the old value.

The window of a VC is the time from a sample to the end of the VC's current open run,
or, if the VC is closed at the sample, to the end of the run that it starts at the next
entry start (that start itself when it stays closed), as the port knows it then. It is
the least of these, each found only where it applies, and saturates at
2^17 - 1 ns:

* RUNNING: the rest of the current entry, plus run(next, v) in ns if v is open in the
  next entry. The next entry is entry k + 1, or entry 0 at the cycle end.
* A list start ahead of the port: the time to it, plus run(0, v) of the starting list if
  v is open in that list's entry 0. The list starts are the swap, when the next
  pending-grid start is at or past the change time, and the resumption in SAFE_READY.
* A pending change time that is less than 2^17 ns ahead while the next pending-grid
  start is before it: the time to the change time.

While the pending grid is still being anchored, its next start is taken to be before the
change time, so only the change-time term applies, and a change time already passed
gives 0, because the swap can follow the anchor within 32 ns. In SAFE_ANCHOR every window is 0, and
so is a window in SAFE_READY before the resumption is known and the first window after
the fit check turns on.

A frame fits when its duration plus FIT_MARGIN = 64 ns is at most its VC's window of a
sample that is at most eight cycles older than the grant. The margin covers ordinary
motion (at most 7 ns a sample) between that sample and the grant, so a granted frame
never ends after its window. In DISABLED and IDLE modes there is no fit check. A port
holds grants in the first cycle of FIRST, RUNNING or SAFE_READY that follows SAFE_ANCHOR,
DISABLED or IDLE, because the selector formed the fit flags of that cycle without the
check.

Eligibility, ranking and drops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A VC is eligible for a grant when the port's mode allows grants, its gate is open at
gate_mask in the grant cycle, its head is valid and its frame fits. The selector forms a
head's duration within two cycles of first seeing it, as head or as second frame. Until
then the head counts as fitting only if a 256-byte frame would fit.

In cycle numbers, a grant in cycle g is checked against the window that the selector saw
in cycle g - 2. A frame that has stayed in place, as head or as second frame, since cycle
g - 4 or earlier is checked with its own duration, and any other frame as if it were 256
bytes long. A head that goes away without a grant or drop and comes back counts as a new
frame. A change of link_rate holds grants and drops in the cycle of the change and the
next, and every frame then counts as first seen in the cycle of the change.

A head is dropped when its VC's longest run in the running list is neither 0 nor 255
and its duration plus DROP_MARGIN exceeds that run in ns, where DROP_MARGIN is
FIT_MARGIN + 32 ns + one run unit (2^RUN_SHIFT ns). The fit check wants 64 ns beyond the
duration, the first window of an entry comes from a sample up to 7 ns past its start and
is used up to eight cycles later, and the run table rounds every run down to its unit.
So a head that is not dropped fits the window at the start of its VC's longest run, and
one that is dropped would fit no window, or one only a few ns wider than it. For
example, with a 16 ns unit and a longest run of 1,008 ns, heads up to 896 ns are kept.
The drop rule uses the longest runs of the list that gate_mask shows. With s the cycle in
which the time inputs show the sample of a swap or a resumption, no drop is given in
cycles s + 4 to s + 9, and from s + 10 drops use the longest runs of the list that
started. Drops apply in RUNNING, SAFE_ANCHOR and SAFE_READY while the port has a running
list (a port that was FIRST before a jump has none), need neither an open gate nor
link_ready, count in DROPS and set the DROP cause. A VC that is closed in the whole list
(longest run 0) keeps its frames, and so does one with an endless or saturated run. A
drop needs the frame's own duration, so it comes at the earliest four cycles after the
frame is first seen. A head that is due for a drop is dropped even when it would fit its
current window.

Among the VCs eligible for a grant or a drop the highest VC_PRIORITY wins. Among equal
priorities the first VC after the last one granted or dropped, in increasing order and
wrapping, wins. After reset VC 0 comes first. A winning grant waits for link_ready, and
nothing of lower rank goes in the meantime. An eligible top-ranked VC is granted within
two cycles of link_ready, and a link that is ready in every cycle gets a grant in every
cycle while some VC stays eligible.

The selector ranks the VCs one cycle ahead, on the heads, gates and enables of that cycle
and the frames in flight of the next, and the winner goes in the next cycle if its head is
still valid and, for a grant, its gate is still open, the link is ready and fewer than
four frames are in flight. With four frames in flight in the next cycle no grant is
ranked, so a due drop of lower priority goes. A VC whose gate opens therefore takes part
in the ranking from the cycle after the opening, and in the cycle of the opening a VC of
lower rank can still go. When the winner's gate closes in the grant cycle, nothing goes
in that cycle.

Frames in flight and overruns
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every grant enters its VC into a four-deep queue of frames in flight, which link_done
pops in order. If the gate of a frame's VC is closed at gate_mask in any cycle after its
grant up to and including the cycle of its done strobe, OVERRUNS counts one for that
frame at its done strobe and the OVERRUN cause is set. Link retries cause this. The frame
is never cut.

Neighbour faults
~~~~~~~~~~~~~~~~

A head whose head_valid falls without a grant or drop is not granted in that cycle, and
nothing is counted for it. A link_done with no frame in flight is ignored. A link_ready
with four frames in flight gets no grant. A head_len that changes under head_valid may
be checked, granted or dropped with its old length. The block neither hangs nor counts
twice on any of these, and the bound checkers flag each one in simulation.

Registers
---------

The slave follows the bus rules of Dornoch-DPLL: one write and one read at a time, each
of AW, W and AR held in a one-entry register whose ready is high while it is empty,
SLVERR for an address with no register, a write to a read-only register and the locked
cases below, byte strobes honoured, address bits 1:0 ignored, and awprot and arprot
ignored. A read of a list entry waits for the list RAM, whose reads go to the port
engine first, then to the commit pass, then to the bus. The map is 16 KB
(AXI_ADDR_W = 14).

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - access
     - contents
   * - 0x0000
     - ID
     - RO
     - 0x4547_0100
   * - 0x0004
     - SIZES
     - RO
     - NUM_PORTS in 3:0, NUM_VCS in 11:8, LIST_DEPTH in 22:16
   * - 0x0008
     - IRQ_PORTS
     - RO
     - bit p: port p has a cause set that is enabled
   * - 0x0100 + 0x100·p
     - port p block
     -
     - the table below
   * - 0x1000 + 0x200·p + 0x100·b + 4·e
     - list window
     - RW
     - entry e of physical bank b of port p; writes only to the edit bank

Port block (offsets from the block's base):

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - access
     - contents
   * - 0x00
     - CTRL
     - RW
     - ENABLE (0); COMMIT (4) and CANCEL (5) are commands that read as 0
   * - 0x04
     - STATUS
     - RO
     - MODE (2:0), RUN_BANK (4), CHECKING (5), PENDING (6), ENTRY (13:8), the running
       list's current entry in RUNNING and 0 in the other modes
   * - 0x08
     - EDIT_CYCLE
     - RW, locked
     - C of the edit bank, 30 bits
   * - 0x0C
     - EDIT_PHASE
     - RW, locked
     - P of the edit bank, 30 bits
   * - 0x10
     - EDIT_LENGTH
     - RW, locked
     - N of the edit bank, 7 bits
   * - 0x14
     - EDIT_SHIFT
     - RW, locked
     - RUN_SHIFT of the edit bank, 4 bits
   * - 0x18, 0x1C
     - CHANGE_SEC_LO, CHANGE_SEC_HI
     - RW, locked
     - change time seconds, 48 bits
   * - 0x20
     - CHANGE_NS
     - RW, locked
     - change time nanoseconds, 30 bits
   * - 0x24 to 0x30
     - RUN_CYCLE, RUN_PHASE, RUN_LENGTH, RUN_SHIFT
     - RO
     - the same parameters of the running bank
   * - 0x34
     - SAFE_MASK
     - RW
     - gate mask in SAFE_ANCHOR and SAFE_READY, 8 bits
   * - 0x38
     - VC_PRIORITY
     - RW
     - priority of VC v in bits 4v+2:4v, higher wins
   * - 0x3C
     - OVERHEAD
     - RW
     - frame overhead in ns, 16 bits
   * - 0x40 to 0x4C
     - BYTE_TIME0 to BYTE_TIME3
     - RW
     - ns per byte with 8 fraction bits, 16 bits, selected by link_rate
   * - 0x50
     - IRQ_STATUS
     - W1C
     - SWAP (0), REFUSED (1), DROP (2), OVERRUN (3), JUMP (4), SHORT (5)
   * - 0x54
     - IRQ_ENABLE
     - RW
     - the same bits
   * - 0x60 to 0x74
     - DROPS, OVERRUNS, JUMPS, SWAPS, REFUSED, SHORT
     - RO, write clears
     - event counters
   * - 0x80 + 4v
     - GRANTS_v
     - RO, write clears
     - grants of VC v

The edit bank is the physical bank that is not RUN_BANK. RUN_BANK is 0 after reset
and toggles at every swap. "Locked" registers, and list entries of the edit bank, get
SLVERR and keep their value while a commit holds the lock, which Schedule changes
describes. A write to an entry of the running bank always gets SLVERR. Entries are
not reset, so software writes every entry of a list before committing it. Registers of a
port at or above NUM_PORTS, and GRANTS of a VC at or above NUM_VCS, are unmapped.

A COMMIT is checked against CTRL.ENABLE as the same write leaves it. One write of
ENABLE and COMMIT to a DISABLED port therefore enables it and starts the commit, and a
write that sets COMMIT and clears ENABLE gets SLVERR. STATUS.ENTRY reads as zero outside
RUNNING, and it shows a new entry within eight cycles of the cycle in which the time
inputs first show a value at or past the entry's start. The priority fields of VCs at or
above NUM_VCS read as zero and ignore writes.

A write takes effect in the cycle in which its bvalid rises, and COMMIT and CANCEL reach
the units as one-cycle commands in that cycle. A write with no strobe set changes
nothing and gets the response its address would get. A register read returns the
registers as they are in the cycle after its AR handshake, and its rvalid rises three
cycles after the handshake at the earliest. A list entry access waits for the list RAM,
and a list write that leaves some strobes clear reads the entry first and writes the
merged entry.

Counters are 32 bits and stay at 2^32 - 1 once there. A drop or overrun is counted and
sets its cause two cycles after the cycle of its grant_valid or link_done, and irq rises
in the cycle after that when the cause is enabled. A write with any strobe set clears a
counter, and an event in the cycle of the clear is lost. SHORT adds the number of short
intervals of a passed commit. IRQ_STATUS bits are sticky and cleared by writing
one; an event in the cycle of the clearing write keeps its bit set. irq is registered
and is high in the cycle after any port has a bit of IRQ_STATUS & IRQ_ENABLE set.

The C header sw/dnd_egress_regs.h holds the same offsets and fields.

List window
~~~~~~~~~~~

Each port has its own list RAM. It holds both banks, two entries to a word, and serves
one read a cycle, to the port engine first, then to the commit pass, then to the bus. A
bus access to a list entry therefore waits while the engine or a commit pass of the same
port reads, and their reads are limited as follows:

* The port engine reads at most one word for each entry that its running list starts,
  and at most two for a pending fetch or a swap. An entry lasts at least 32 ns, which is
  19 cycles of the time bus at 600 MHz and still 16 when Dornoch-DPLL steps the time by
  up to 5 ns within it, so the engine's entry reads are at least 16 cycles apart.
* A commit pass of a list of N entries reads each word that holds one of them at most
  three times: once forward for the effective list, then twice back, because a run that
  reaches the last entry goes on in entry 0, so the first backward sweep finds the runs
  across the cycle end and the second writes the run table. That is at most
  R = 3·⌈N/2⌉ reads, 96 at the shipped LIST_DEPTH, and at about two cycles a read it is
  the 200 cycles of the commit pass.

With the RAM free, a list access takes at most 8 cycles from its handshake (AR, or the
later of AW and W) to rvalid or bvalid, and this includes one cycle behind a list access
of the other direction. Adding two reads for one pending fetch or swap, the R reads of a
commit pass of the port that the wait overlaps (0 if there is none) and one entry read
in every 16 cycles, a list read or write completes within

   T = 10 + R + ⌈(10 + R) / 15⌉ cycles

of its handshake, with no jump in the wait. A write refused with SLVERR is held to the
same bound. A jump in the wait adds two cycles for each anchor or resumption it causes.

.. list-table::
   :header-rows: 1

   * - commit pass in the wait
     - R
     - T (cycles)
   * - none
     - 0
     - 11
   * - N = 1 or 2
     - 3
     - 14
   * - N = 3 or 4
     - 6
     - 18
   * - N = 16
     - 24
     - 37
   * - N = 64
     - 96
     - 114

Reset
-----

rst_n asserts at once and is released through a three-flop synchronizer. While reset is
asserted and on the release edge the AXI slave is not ready and shows no response,
grant_valid and irq are low and every gate_mask bit is closed, also in the cycles between
the fall of rst_n and the next clock edge. irq stays low in the first cycle after release,
because every interrupt cause is then clear. After release every port is DISABLED, every
register and counter is zero, no frame is in flight and the remainder unit is idle. A
request presented on AXI in the first cycle after release is taken in that cycle. The
list RAMs and run tables keep no defined contents across a reset. The time bus is only
an input, so Dornoch-DPLL can be reset alone; the scheduler sees that as time_valid low,
that is as a jump.

Where requests meet
-------------------

* List RAM reads: the port engine first, then the commit pass, then the bus. A bus write
  to an entry is a read and a write of its RAM word, and only the bus writes the list
  RAM, so the pair is never split by another writer.
* A second commit waits for the first to end unless its write also cancels the first. A
  cancel with its bvalid up to two cycles after the cycle in which the time inputs show a
  swap's crossing sample wins and there is no swap. From three cycles after that cycle the
  cancel is too late, so the swap happens and the cancel finds nothing to cancel. The
  COMMIT of that write then commits the edit bank as the swap leaves it, which holds the
  list that was running before, just as a COMMIT written after the CANCEL would. The lock
  belongs to this new commit, and the refusal or swap of the one it replaced does not
  release it.
* A jump during an anchor restarts it. A jump sample never swaps, so a swap due on that
  sample waits for the re-anchored pending grid.
* A drop and a grant of the same port go by rank, one per cycle.
* A CTRL write that clears ENABLE with its bvalid up to three cycles after the cycle in
  which the time inputs show a swap's crossing sample wins. The port is DISABLED and the
  swap does not happen (RUN_BANK, SWAPS and the SWAP cause are unchanged).
* The lock of a swapped commit ends five cycles after the cycle in which the time inputs
  show its crossing sample. Locked registers and list entries get SLVERR with bvalid up
  to then and take writes from the next cycle, list entries only in the new edit bank.
* An event counted in the cycle of a counter clear is lost; an interrupt cause set in the
  cycle of its clearing write stays set.

Targets
-------

.. list-table::
   :header-rows: 1

   * - figure
     - target
   * - gate change at gate_mask
     - exactly L = 4 cycles after the first sample at or past the entry's start
   * - grants
     - none on a closed gate, none that ends after its window, at most one grant or drop
       per port per cycle
   * - work conservation
     - an eligible top-ranked VC is granted within 2 cycles of link_ready
   * - rate
     - a grant in every cycle in which the link is ready, to the same VC or another
   * - progress
     - every head is granted or dropped while its VC's gate opens in the running list
   * - jump
     - SAFE_MASK at gate_mask within L + 2 cycles of the jump; every anchor done within
       2·NUM_PORTS·40 cycles of the last jump; the list resumes exactly at the first
       grid start after its anchor
   * - schedule change
     - the swap exactly at the first pending-grid start at or after the change time,
       also with all ports changing at one change time
   * - list window access
     - rvalid or bvalid within T = 10 + R + ⌈(10 + R) / 15⌉ cycles of the handshake (114 at
       most in the shipped build)
