Registers
---------

Software configures and watches the block through a 32-bit AXI4-Lite slave with a 4 KB
map (AXI_ADDR_W = 12). The configuration registers drive the units directly, the status
registers show the live state of the servo and the selector, and 32-bit event counters
count every ingress drop reason per port and every loop event. One interrupt line
reports the sticky causes that software has enabled. The C header sw/dnd_regs.h holds
the same offsets, masks and shifts.

Bus behaviour
~~~~~~~~~~~~~

The slave handles one write and one read at a time. Each of AW, W and AR has a one-entry
holding register, and its ready is high whenever that entry is empty. The AW and W
entries are freed by the B handshake and the AR entry by the R handshake, so awready,
wready and arready stay low from their handshake until the response is taken. AW and W
may arrive in either order or in the same cycle. A write is applied in the cycle after
both are held, and bvalid rises in the cycle after that. bvalid, bresp, rvalid, rdata and
rresp are held until the master takes them. The read data leaves a two-stage read mux,
so rvalid rises three cycles after the AR handshake at the earliest.

While reset is asserted awready, wready and arready are low, and bvalid and rvalid are
low from the first clock edge in reset. A request presented in the first cycle after reset is accepted in that cycle.
awprot and arprot are ignored, and address bits 1:0 are ignored, so every access is a
whole 32-bit word.

Responses are OKAY except in these cases, which get SLVERR and change nothing:

* a read or write of an address with no register in the tables below;
* a write to a read-only register (ID, BUILD, STATUS, the time, frequency and PBO
  snapshots, PORT_STATUS);
* a write to any STEP word while STATUS.STEP_BUSY is set;
* a write to UPD_INT that would leave a value other than 0 or 9,155 to 600,000,000 in
  bits 29:0, taken after the strobed bytes are merged with the value in force (see
  Update interval below); the staged UPD_FRAC is not committed either.

Write strobes select bytes. A write updates only the bytes whose wstrb bit is set and
keeps the other bytes, and this holds for command, clear-by-one and staging registers
too. A write with wstrb = 0 changes nothing and gets the response its address would get.
Bits that a register does not implement read as zero and ignore writes.

Ordering. A read returns the registers as they are in the cycle after its AR
handshake, which we call its sample cycle. It sees every write whose bvalid rose in
that cycle or earlier, and no later write. So when AW, W and AR for one register all
complete their handshakes in the same cycle, the read returns the old value. A
configuration output changes in the cycle in which the write's bvalid rises, and the
command pulses (sw_cmd.step_req, sw_cmd.pbo_clear) are high for exactly that cycle.

Multi-word values
~~~~~~~~~~~~~~~~~

A value wider than 32 bits that the block changes by itself (time, frequency word, PBO)
is read through a snapshot. Reading the lowest word of the group returns the live value
of its sample cycle and copies the whole group into snapshot registers in that cycle.
The other words of the group return the snapshot, so software reads the low word first
and then the others in any order. For example TIME_FRAC_LO read with its AR handshake in
cycle c returns bits 31:0 of the fraction of the time bus in cycle c + 1, and TIME_NS
read afterwards returns the nanoseconds of that same bus cycle. The snapshots reset to
zero.

A value wider than 32 bits that software writes (the free-run word, the update interval
and the software step) is written through staging registers. The lower words only load
their staging register. The write of the highest word commits the whole value at once.
Reads of FREE_FREQ_LO and UPD_FRAC return the committed value, not the staged one. The
STEP words have no separate committed copy: they read back as written, and
sw_cmd.step is driven from them.

Software step
~~~~~~~~~~~~~

Software writes STEP_FRAC_LO, STEP_FRAC_HI, STEP_NS and STEP_SEC_LO, then STEP_SEC_HI.
The STEP_SEC_HI write pulses sw_cmd.step_req for one cycle with sw_cmd.step holding the
five words. STATUS.STEP_BUSY is high in that cycle and while the servo holds
csr.sw_step_busy, which it must raise no later than the cycle after the pulse. While the
step is busy every write to a STEP word gets SLVERR and is ignored, so sw_cmd.step stays
constant until the servo has applied it. The step is normalized as in the Steps format
(signed seconds, then nanoseconds and fraction added), so STEP_NS must be below 10^9.
The register does not check it. STEP_NS is a 32-bit nanosecond field, but only bits 29:0
are stored. A write ignores bits 31:30, which read back as zero, so writing 0xC75B_CD15
gives a step of 123,456,789 ns and an OKAY response. The fall of STEP_BUSY sets the
SW_STEP_DONE interrupt cause.

Event counters
~~~~~~~~~~~~~~

Every counter is 32 bits wide, counts one for each cycle in which its event pulse is
high, and stays at 2^32 - 1 once it gets there. A write of any value with at least one
strobe bit set clears the counter, and COMMAND.COUNTER_CLEAR clears all counters. An
event pulse is registered once before it is counted, so an event at the unit's output
in cycle e is seen by a read whose AR handshake is in cycle e + 1 or later. An event
that is counted in the same cycle as a clear is applied after the clear, so the counter
reads 1. Port failures are counted on each rising edge of csr.port_failed[p].

Interrupt
~~~~~~~~~

IRQ_STATUS holds the sticky causes. A cause bit is set on its event and cleared by
writing one to it. When a new event and the clearing write meet in one cycle the bit
stays set. irq is registered and is high in the cycle after any bit of
IRQ_STATUS & IRQ_ENABLE is set. Causes are recorded whatever the enable mask, so
enabling a cause with its bit already set raises irq.

===  ==============  ==================================================================
bit  cause           set by
===  ==============  ==================================================================
0    SELECT_CHANGE   servo_events.select_change
1    STEP            servo_events.step (any step applied, software or servo)
2    HOLDOVER_ENTRY  servo_events.holdover_entry
3    LOCK_GAINED     servo_events.lock_gained
4    LOCK_LOST       servo_events.lock_lost
5    REAL_STEP       servo_events.real_step
6    SECONDS_STEP    servo_events.seconds_step
7    PORT_FAILED     a rising edge of csr.port_failed on any port
8    TX_REFUSED      csr.tx_refuse on any port
9    BABBLING        a rising edge of the babbling flag on any port
10   SW_STEP_DONE    the fall of STATUS.STEP_BUSY
===  ==============  ==================================================================

Register map
~~~~~~~~~~~~

Access: RO read-only, RW read-write, WO write-only (reads as zero), W1C write one to
clear, RC counter (write clears), ST staging (commits on the highest word).

=========  ================  ======  ============  ============================================
address    name              access  reset         contents
=========  ================  ======  ============  ============================================
0x000      ID                RO      0x444E_4401   block identity
0x004      BUILD             RO      0x0000_0803   build options (default build shown)
0x008      COMMAND           WO      0             command pulses
0x00C      CTRL              RW      0             servo enable, revertive selection
0x010      STATUS            RO      live          servo status
0x014      IRQ_STATUS        W1C     0             pending interrupt causes
0x018      IRQ_ENABLE        RW      0             interrupt enable mask, same bits
0x020      TIME_FRAC_LO      RO      live          time fraction 31:0, takes the time snapshot
0x024      TIME_FRAC_HI      RO      0             [7:0] time fraction 39:32
0x028      TIME_NS           RO      0             nanoseconds, 32-bit field, 31:30 read zero
0x02C      TIME_SEC_LO       RO      0             seconds 31:0
0x030      TIME_SEC_HI       RO      0             [15:0] seconds 47:32
0x034      TIME_INFO         RO      0             [15:0] cycle count, [17:16] epoch, [31] valid
0x038      FREQ_LO           RO      live          bus frequency word 31:0, takes the snapshot
0x03C      FREQ_HI           RO      0             [9:0] frequency word 41:32
0x040      PBO_FRAC          RO      live          [15:0] PBO fraction, takes the PBO snapshot
0x044      PBO_NS            RO      0             [29:0] PBO nanoseconds
0x048      PBO_SEC_LO        RO      0             PBO seconds 31:0
0x04C      PBO_SEC_HI        RO      0             PBO seconds 48:32, sign-extended to 32 bits
0x050      STEP_FRAC_LO      RW      0             step fraction 31:0
0x054      STEP_FRAC_HI      RW      0             [7:0] step fraction 39:32
0x058      STEP_NS           RW      0             step nanoseconds, 32-bit field, below 10^9
0x05C      STEP_SEC_LO       RW      0             step seconds 31:0
0x060      STEP_SEC_HI       RW      0             [15:0] step seconds 47:32 (signed), commits
0x064      FREE_FREQ_LO      ST      0xAAAA_AAAB   free-run word 31:0
0x068      FREE_FREQ_HI      RW      0x0000_01AA   [9:0] free-run word 41:32, commits
0x070      KP_ACQ            RW      0             acquisition proportional gain
0x074      KI_ACQ            RW      0             acquisition integral gain
0x078      KP_TRK            RW      0             tracking proportional gain
0x07C      KI_TRK            RW      0             tracking integral gain
0x080      CLAMP             RW      0x15D8_67C4   [28:0] frequency clamp, LSB
0x084      LOCK_THR          RW      0x0014_0000   lock threshold, 16.16 ns (20 ns)
0x088      LOCK_COUNT        RW      16            [15:0] samples per lock block
0x08C      UNLOCK_THR        RW      0x0064_0000   unlock threshold, 16.16 ns (100 ns)
0x090      UNLOCK_COUNT      RW      4             [15:0] updates over UNLOCK_THR for ACQUIRE
0x094      STEP_THR          RW      1000          step threshold, whole ns
0x098      GATE_CTRL         RW      0x0004_1010   outlier gate settings
0x09C      GATE_FLOOR        RW      0x0014_0000   gate floor, 16.16 ns (20 ns)
0x0A0      GATE_TOL          RW      0x0032_0000   run tolerance, 16.16 ns (50 ns)
0x0A4      GATE_D_INIT       RW      0x0004_0000   initial deviation d0, 16.16 ns (4 ns)
0x0A8      HOLD_CTRL         RW      13            [4:0] memory window, log2 updates
0x0AC      HOLD_MAX_DRIFT    RW      0xFFFF_FFFF   largest drift slope per update
0x0B0      SEL_CTRL          RW      0x001E_0408   selector counts and quality
0x0B4      SEL_TIMERS        RW      0x0040_0020   [15:0] hold-off, [31:16] wait-to-restore
0x0B8      UPD_FRAC          ST      0x0000_8C00   [15:0] update interval fraction, 2^-16
0x0BC      UPD_INT           RW      18310         [29:0] update interval, cycles, commits
                                                   (0 or 9,155 to 600,000,000)
0x0C0      PPS_WIDTH         RW      600000        [23:0] 1PPS width, cycles
0x0C4      TICK_PERIOD       RW      1000000       [29:0] tick period, ns
0x0C8      REGEN_RATE        RW      0             [4:0] regeneration rate, log2 per second
0x0CC      REGEN_CTRL        RW      0x0020_0000   regenerator settings
0x100      CNT_EPOCH_DROP    RC      0             servo_events.epoch_drop
0x104      CNT_OUTLIER       RC      0             servo_events.outlier
0x108      CNT_REAL_STEP     RC      0             servo_events.real_step
0x10C      CNT_STEP          RC      0             servo_events.step
0x110      CNT_SECONDS_STEP  RC      0             servo_events.seconds_step
0x114      CNT_SELECT        RC      0             servo_events.select_change
0x118      CNT_HOLDOVER      RC      0             servo_events.holdover_entry
0x11C      CNT_LOCK_GAINED   RC      0             servo_events.lock_gained
0x120      CNT_LOCK_LOST     RC      0             servo_events.lock_lost
0x124      CNT_CLAMP_HIT     RC      0             servo_events.clamp_hit
0x128      CNT_TX_SENT       RC      0             csr.tx_sent
=========  ================  ======  ============  ============================================

Each port p has a block at 0x400 + 0x80·p (0x400 to 0x7FF for eight ports). Offsets
are from the block base.

=========  ================  ======  ============  ============================================
offset     name              access  reset         contents
=========  ================  ======  ============  ============================================
0x00       PORT_CTRL         RW      0x0880_0000   port settings
0x04       RX_LATENCY        RW      0             receive latency, 16.16 ns
0x08       PATH_DELAY        RW      0             path delay, 16.16 ns
0x0C       PORT_STATUS       RO      live          selector state, babbling, failed, quality
0x10       CNT_FRAMING       RC      0             rx_events.framing
0x14       CNT_ERROR_FLAG    RC      0             rx_events.error_flag
0x18       CNT_BAD_CHECK     RC      0             rx_events.bad_check
0x1C       CNT_RATE          RC      0             rx_events.rate
0x20       CNT_DUPLICATE     RC      0             rx_events.duplicate
0x24       CNT_STALE         RC      0             rx_events.stale
0x28       CNT_FAR_AHEAD     RC      0             rx_events.far_ahead
0x2C       CNT_RESYNC        RC      0             rx_events.resync
0x30       CNT_FIFO_FULL     RC      0             rx_events.fifo_full
0x34       CNT_ACCEPTED      RC      0             rx_events.accepted
0x38       CNT_TX_COMMIT     RC      0             csr.tx_commit[p]
0x3C       CNT_TX_REFUSE     RC      0             csr.tx_refuse[p]
0x40       CNT_FAILURES      RC      0             rising edges of csr.port_failed[p]
=========  ================  ======  ============  ============================================

Every other address, including 0x01C, 0x06C, 0x0D0 to 0x0FC, 0x12C to 0x3FC and
offsets 0x44 to 0x7C of each port block, gives SLVERR.

Smaller builds
~~~~~~~~~~~~~~

The map keeps all eight port blocks whatever the NUM_PORTS parameter, so software and
sw/dnd_regs.h use the same addresses in every build. In a build with fewer ports
(NUM_PORTS = 2 or 4) the blocks of the absent ports (p ≥ NUM_PORTS) read as zero and
ignore writes. They give the same responses as the block of a present port: their
PORT_CTRL, RX_LATENCY, PATH_DELAY and counter words answer OKAY, a write to their
PORT_STATUS and any access to offsets 0x44 to 0x7C answer SLVERR. The REGEN_CTRL
TX_ENABLE bits of absent ports also read as zero and ignore writes. BUILD.NUM_PORTS
tells software how many blocks are live. For example with two ports a write of
0xFFFF_FFFF to 0x500 (PORT_CTRL of port 2) answers OKAY and a read of it returns zero,
and REGEN_CTRL reads 0x0F7F_FF03 after a write of all ones.

Fields
~~~~~~

==============  =======  ==============  =====  ================================================
register        bits     field           reset  meaning
==============  =======  ==============  =====  ================================================
BUILD           0        DRIFT_EN        1      drift compensation is built in
BUILD           1        REGEN_EN        1      regenerator is built in
BUILD           11:8     NUM_PORTS       8      number of ports of the build (2, 4 or 8)
COMMAND         0        COUNTER_CLEAR          clear every event counter
COMMAND         1        PBO_CLEAR              pulse sw_cmd.pbo_clear, the servo zeroes PBO
CTRL            0        SERVO_ENABLE    0      loop_cfg.servo_enable
CTRL            1        REVERTIVE       0      sel_cfg.revertive
STATUS          1:0      MODE            live   loop mode (0 FREE_RUN, 1 ACQUIRE, 2 TRACK,
                                                3 HOLDOVER)
STATUS          4        SRC_VALID       live   the servo has a current source
STATUS          10:8     SRC_PORT        live   current source port
STATUS          15:12    OWN_QUALITY     live   quality of our own broadcasts
STATUS          21:16    HOLD_FILL       live   holdover ring fill, blocks (0 to 32)
STATUS          24       STEP_BUSY       live   a software step is pending in the servo
KP_*, KI_*      15:0     MANT            0      gain mantissa
KP_*, KI_*      21:16    SHIFT           0      gain right shift (gain = mant·2^-shift)
GATE_CTRL       7:0      K               16     gate factor, 6.2 fixed point (4.0)
GATE_CTRL       15:8     WARMUP          16     warm-up samples W
GATE_CTRL       19:16    RUN_LEN         4      consistent rejections for a real step (2 to 15)
SEL_CTRL        7:0      QUALIFY         8      live updates to qualify
SEL_CTRL        15:8     LOSS            4      missed update intervals to declare loss
SEL_CTRL        19:16    ACCEPT_QUAL     14     worst acceptable quality
SEL_CTRL        23:20    HYSTERESIS      1      rank margin for a revertive switch
SEL_TIMERS      15:0     HOLD_OFF        32     hold-off, update intervals
SEL_TIMERS      31:16    WAIT_RESTORE    64     wait-to-restore, update intervals
REGEN_CTRL      7:0      TX_ENABLE       0      ports that send our broadcasts, bit p for port p
REGEN_CTRL      15:8     CHANNEL         0      channel of our broadcasts
REGEN_CTRL      22:16    LEAD            32     launch lead, cycles (16 to 64)
REGEN_CTRL      27:24    IDENTITY        0      our master identity
PORT_CTRL       0        ENABLE          0      port enabled
PORT_CTRL       15:8     CHANNEL         0      time channel
PORT_CTRL       19:16    PRIORITY        0      selection priority, lower ranks first
PORT_CTRL       23:20    BUCKET_DEPTH    8      token bucket depth, 0 to 3 act as 4, 9 to 15 as 8
PORT_CTRL       31:24    BABBLE_CLEAR    8      update intervals without a drop that clear
                                                babbling
PORT_STATUS     2:0      STATE           live   selector state (0 DISABLED, 1 QUALIFYING,
                                                2 STANDBY, 3 SELECTED, 4 FAILED, 5 HOLD_OFF)
PORT_STATUS     4        BABBLING        live   babbling flag
PORT_STATUS     5        FAILED          live   csr.port_failed[p]
PORT_STATUS     11:8     QUALITY         live   last quality received
==============  =======  ==============  =====  ================================================

The free-run word resets to F_nom and the clamp to its largest value (200 ppm). The
update interval resets to 18,310 + 0x8C00·2^-16 = 18,310.546875 cycles, which is
32,768 updates per second at 600 MHz. The gains reset to zero, so software must
program them from the gain rule in the Loop filter section before enabling the servo.

Update interval. The register block keeps the update interval within the specified
rates of 1 to 65,536 updates per second: UPD_INT holds 0, which stops the update tick, or
9,155 to 600,000,000 whole cycles at 600 MHz. A write that would leave any other value
in bits 29:0 gets SLVERR and changes nothing, so UPD_INT always reads back the interval
in force and the UPD_FRAC staging register keeps its value for the next write. The value
is taken after the strobed bytes are merged with the value in force and bits 31:30 are
dropped. For example, with 9,155 (0x23C3) in force, a write of 1,024 or of
0xFFFF_FFFF gets SLVERR, a write of 0x0000_00FF with wstrb = 0001 gives 9,215, a write of
0 with wstrb = 0001 (8,960) gets SLVERR, and a write of 0xC000_4786 gives 18,310. The
holdover memory needs ticks at least 1,024 cycles apart, and the merge queue is sized to
drain within half the shortest interval.
The holdover drift cap is in the units of the Holdover section, and its reset value
leaves the slope uncapped. The BUILD value follows the DRIFT_EN, REGEN_EN and NUM_PORTS
parameters, for example 0x0000_0203 for the default options with two ports.
