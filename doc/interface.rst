Chinon-DMC interface specification
==================================

Chinon-DMC is a dual-channel LPDDR5 memory controller. Six AXI4 ports with
256-bit data share two x16 channels that run at 6400, 3200 or 1600 MT/s. Each
channel ends at a DFI-style interface to a PHY, which carries decoded commands
on two phases per controller cycle. A 32-bit APB port holds the configuration,
the rate profiles, status and counters.

Each port splits its AXI bursts into 64-byte line requests and hashes every
line to a channel, bank group, bank, row and column. A channel keeps two full
copies of its command queues. Requests normally enter the active copy. Once a
frequency switch is armed they enter the other copy, the shadow, which cannot
issue before the swap. A two-stage scheduler picks commands from the active
copy under the control of per-port token-bucket regulators, refresh, power
management and the switch sequencer. Read data returns through a per-channel
read return buffer and a crossbar into the reorder buffer of its port, which
releases R beats in AXI order per ID.

Everything from the AXI pins to the DFI pins runs on ``clk`` at 400 MHz. The
APB port runs on ``pclk`` (up to 200 MHz), asynchronous to ``clk``. The DRAM
clocks CK and WCK live in the PHY. WCK:CK is 4:1 at every rate, so one CK
carries 16 bytes on a x16 channel.

::

   AXI port 0..5 ---> port front end ---> admission ---> active / shadow queues
        ^              (split, map)          ^                 | (per channel)
        |                                    |                 v
        | R, B        reorder buffer     regulators      scheduler <--> timing engine
        |                 ^                                    |      ^       ^
        +-----------------+-- return crossbar <-- read return  v      |       |
                                                  buffer <-- PHY interface   refresh,
                                                                | ^          power
                                                                v |
   APB (pclk) --> bridge --> registers, counters        DFI channel 0, 1
                                   |
                         switch sequencer, rate governor (both channels)

Builds and parameters
---------------------

Two builds are shipped. They are the same top module ``chn_dmc`` with the
parameter values below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Large build
     - Small build
   * - ``NUM_CH``
     - Channels
     - 2
     - 1
   * - ``NUM_PORTS``
     - AXI ports
     - 6
     - 3
   * - ``RQ_DEPTH``
     - Read entries per channel and queue copy
     - 64
     - 32
   * - ``WQ_DEPTH``
     - Write entries per channel and queue copy
     - 32
     - 16
   * - ``NUM_BANKS``
     - Banks per channel (4 bank groups of 4)
     - 16
     - 16
   * - ``RRB_LINES``
     - Read return buffer lines per channel
     - 32
     - 32
   * - ``CAP_RESET``
     - Reset value of the per-port queue caps
     - 16
     - 32

Every port has a 128-line read reorder buffer in both builds. The queue depths
and bank count are parameters so that the proofs can run on 4-entry queues and
two banks.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Description
   * - ``clk``
     - in
     - Core clock, 400 MHz, for the AXI ports, queues, registers and DFI
   * - ``rst_n``
     - in
     - Active-low reset of the ``clk`` domain, asserted asynchronously and
       released synchronously inside the block
   * - ``pclk``
     - in
     - APB clock, up to 200 MHz, asynchronous to ``clk``
   * - ``presetn``
     - in
     - Active-low reset of the APB bridge, asserted asynchronously and
       released synchronously inside the block
   * - ``irq``
     - out
     - Interrupt, high while any enabled bit of INT_STATUS is set

What a reset of each domain does is given under `Errors and resets`_.

AXI ports
---------

AXI signals
~~~~~~~~~~~

Each port is a full AXI4 slave. The port signals are packed into vectors with
one slice per port, so port ``p`` uses bits ``[p*W +: W]`` of a signal of
per-port width ``W``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width per port
     - Direction
     - Use
   * - ``s_axi_awid``, ``s_axi_arid``
     - 8
     - in
     - Transaction ID, every value allowed
   * - ``s_axi_awaddr``, ``s_axi_araddr``
     - 36
     - in
     - Byte address
   * - ``s_axi_awlen``, ``s_axi_arlen``
     - 8
     - in
     - Burst length minus one, up to 256 beats
   * - ``s_axi_awsize``, ``s_axi_arsize``
     - 3
     - in
     - Beat size, 1 to 32 bytes
   * - ``s_axi_awburst``, ``s_axi_arburst``
     - 2
     - in
     - FIXED, INCR or WRAP
   * - ``s_axi_awlock``, ``s_axi_arlock``
     - 1
     - in
     - Exclusive access, done as a normal access
   * - ``s_axi_awcache``, ``s_axi_arcache``
     - 4
     - in
     - Ignored
   * - ``s_axi_awprot``, ``s_axi_arprot``
     - 3
     - in
     - Ignored
   * - ``s_axi_awqos``, ``s_axi_arqos``
     - 4
     - in
     - Ignored (priority comes from the regulators)
   * - ``s_axi_awvalid``, ``s_axi_awready``
     - 1
     - in, out
     - Write address handshake
   * - ``s_axi_wdata``
     - 256
     - in
     - Write data
   * - ``s_axi_wstrb``
     - 32
     - in
     - Write strobes, one per byte lane
   * - ``s_axi_wlast``
     - 1
     - in
     - Last beat of a write burst
   * - ``s_axi_wvalid``, ``s_axi_wready``
     - 1
     - in, out
     - Write data handshake
   * - ``s_axi_bid``
     - 8
     - out
     - ID of the write response
   * - ``s_axi_bresp``
     - 2
     - out
     - OKAY, SLVERR or DECERR
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - 1
     - out, in
     - Write response handshake
   * - ``s_axi_rid``
     - 8
     - out
     - ID of the read beat
   * - ``s_axi_rdata``
     - 256
     - out
     - Read data
   * - ``s_axi_rresp``
     - 2
     - out
     - OKAY, SLVERR or DECERR
   * - ``s_axi_rlast``
     - 1
     - out
     - Last beat of a read burst
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - 1
     - out, in
     - Read data handshake

Bursts and lines
~~~~~~~~~~~~~~~~

The ports take INCR, WRAP and FIXED bursts of any length the protocol allows,
narrow and unaligned transfers, and any strobe pattern. You can have several
bursts outstanding per ID in both directions. Exclusive accesses get OKAY and
are performed as normal accesses, because there is no exclusive monitor.

A port splits each burst into 64-byte line requests, one for each line that the
burst touches, at most one per cycle in each direction. A read requests its
lines in burst order, and a write in the order in which their last beats
arrive, so a WRAP write that starts inside a line and comes back to it requests
that line last. A line request carries the byte enables of the bytes the burst
touches in that line. When all those bytes fall in one 32-byte
half of the line, the DRAM access is a BL16 burst of that half. Otherwise it is
a BL32 burst of the whole line. For a write, the strobes that are set choose
BL16 and its half, and a line in which no strobe is set is a BL16 write of
half 0 with no byte enabled. A FIXED burst makes a single line request. Its
write beats merge into that line, a later beat winning on a byte that two
beats enable, and every beat of a FIXED read returns the same data. Bytes of a
line that a write does not enable keep their previous value.

A write line is offered for admission once all its beats are in the port's
write data buffer. The B response is sent once every line of the burst has been
admitted to a channel queue. The port takes a read burst from its AR slice only
when the reorder buffer has a free line for every line of the burst, and
reserves those lines then, before the burst makes its first line request. A
draining queue therefore never waits on a slow R channel.

Address map
~~~~~~~~~~~

The line address is ``addr[35:6]``. All ports share one map, set by the MAP
registers.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - Channel
     - Parity of (line address AND MAP_CH_MASK). The small build ignores it.
   * - Bank group
     - Bit 1 is the parity of (line address AND MAP_BG1_MASK), bit 0 that of
       MAP_BG0_MASK
   * - Bank
     - Bit 1 is the parity of (line address AND MAP_BA1_MASK), bit 0 that of
       MAP_BA0_MASK
   * - Column (line within the row, 6 bits)
     - Line address bits ``[COL_LSB +: 6]``
   * - Row (18 bits)
     - Line address bits ``[ROW_LSB +: 18]``
   * - Out of range
     - Line address at or above MAP_CAPACITY (in lines)

With the reset values, line address bits 0 and 1 select the bank group, bit 2
the channel, bits 3 and 4 the bank, bits 10 to 5 the column and bits 28 to 11
the row. The block does not check that a map is one-to-one. A map that sends
two lines to one DRAM location is a software error.

Flow control
~~~~~~~~~~~~

Each port takes its AW, AR and W channels through a register slice, one per
channel. A slice holds up to two transfers and its ready output is a register,
so AW, AR and W ready never depend on the signals of the same cycle. The port
takes at most one transfer per cycle from each slice, oldest first, and at the
earliest in the cycle after its handshake. Every latency counted from an AW, AR
or W handshake includes this cycle.

A transfer is in the slice from the cycle after its handshake up to and
including the cycle in which the port takes it. The ready of each slice
follows these rules and no other:

* It is low while ``rst_n`` is asserted and in every cycle up to and including
  the first cycle in which STATUS.INIT_DONE is 1.
* From the next cycle, in which INT_STATUS.INIT_DONE is set (and ``irq`` rises
  if INT_ENABLE.INIT_DONE is 1), it is high in exactly those cycles in which
  the slice holds fewer than two transfers. The slices are empty then, so AW,
  AR and W ready are high in that cycle.

While the port takes a transfer in every cycle, the ready of its slice stays
high, so a master can move one burst per cycle on AW and AR and one beat per
cycle on W with no idle cycle. A full slice holds its ready low until the
cycle after the port takes a transfer from it. Once initialization is done,
the port stops taking transfers for the reasons below and no other:

* It takes the AR at the head of its slice only while the reorder buffer has at
  least as many unreserved lines as the burst needs and fewer than three read
  bursts that it has taken are not yet completely split into line requests. A
  burst needs one line for every 64-byte line it touches, and an SLVERR or
  DECERR burst needs one line. The lines are reserved in the cycle the port
  takes the burst. In the first cycle an AR is at the head of the slice, the
  port counts it as needing 64 lines, the most a burst can touch. While fewer
  than 64 lines are unreserved, the port takes an AR no earlier than its second
  cycle at the head.
* It takes the AW at the head of its slice only while fewer than four write
  bursts that it has taken have not yet had their last W beat taken from the W
  slice.
* It takes a W beat from its slice only once the beat's burst has been taken
  from the AW slice and the write data buffer has room for the beat.

The port holds up to three split line requests between the line splitter and
admission, and the splitter waits only once those three wait. They wait while
the admission copy of the target channel is full or the port has reached its
cap (PORT_CAP) in it. The port then stops taking ARs once three read bursts
wait behind them, so AR ready falls once five read bursts wait beyond those
three line requests, two of them in the slice. With the DRAM side stopped, a
port therefore takes RD_CAP + 8 single-line read bursts to one channel.

The write data buffer holds four lines. Once it is full, the port stops taking
W beats, which in turn stops it taking AWs after four write bursts, so AW ready
falls after six. With the DRAM side stopped, a port therefore takes WR_CAP + 10
single-line write bursts to one channel. With no W beats at all, a port accepts
six AW bursts and then holds AW ready low.

A reorder line is freed as the beats that read it move into the port's R
output queue, which holds four beats. While R is held, at most four lines are
freed, one for each beat in that queue.

The power state of a channel is not among these reasons. A parked channel, and
a channel that waits out an exit time (tXP, tXSR, tXDSM or the tZQLAT of a
switch), admits requests as an active channel does, so a port goes on
accepting until the admission copy or its cap in it is full.

The W slice accepts up to two beats before their AW, but a master must not rely
on that. During a frequency switch the shadow copy is the admission copy, so a
port's ready falls only when its shadow entries are full. The reorder buffer holds 2 x channels x RD_CAP + 64 lines,
which covers a port's reads in both copies plus one maximum burst.

Responses and errors
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Response
     - Effect
   * - Burst touching a line at or above MAP_CAPACITY
     - DECERR
     - No DRAM access. W beats are consumed and dropped. Read data is zero.
   * - Burst crossing a 4 KB boundary, WRAP length other than 2, 4, 8 or 16,
       beat size above 32 bytes
     - SLVERR
     - No DRAM access. W beats are consumed and dropped. Read data is zero.
       SLVERR takes precedence over DECERR.
   * - Exclusive access
     - OKAY
     - Done as a normal access
   * - Any other burst
     - OKAY
     - Normal access

An error burst takes its place in the order of its ID like any other. Its B
response waits for older writes of the same ID, and an error read holds
reorder buffer space and returns its zero beats, with the error response on
every beat and RLAST on the last, after the older reads of its ID.

Read data order
~~~~~~~~~~~~~~~

The port sends the beats of a read burst together and in burst order, and it
never interleaves them with beats of another burst. It starts a burst only
once every line that the burst reads is in the reorder buffer, so a started
burst never waits on the DRAM. An error burst reads no line and can start at
once. Every burst fits, because it touches at most 64 lines (it cannot cross
4 KB), all of them are reserved before its first line request and the buffer
holds 128 lines.

The bursts that can start are, for each ID, the oldest burst not yet started,
once all its lines are present. The port takes them round-robin, not in AR
order. R bursts of different IDs can therefore leave in any order, and a burst
whose line waits for the DRAM, for example on a row conflict, does not hold up
the other IDs of the port.

Within one ID, R bursts leave in the order their ARs were accepted. This holds
for SLVERR and DECERR bursts too. Each holds one reorder line and returns its
zero beats in its turn.

APB port
--------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Use
   * - ``psel``, ``penable``, ``pwrite``
     - 1
     - in
     - APB4 transfer control
   * - ``paddr``
     - 16
     - in
     - Byte address
   * - ``pwdata``
     - 32
     - in
     - Write data
   * - ``pstrb``
     - 4
     - in
     - Write strobes. A write with ``pstrb`` other than 4'hF is refused.
   * - ``pprot``
     - 3
     - in
     - Ignored
   * - ``pready``
     - 1
     - out
     - Transfer done. Every transfer has at least one wait state, because it
       crosses into the ``clk`` domain.
   * - ``prdata``
     - 32
     - out
     - Read data
   * - ``pslverr``
     - 1
     - out
     - Transfer refused, with no effect

All registers live in the ``clk`` domain. The bridge passes each transfer
across with a request and acknowledge handshake, so the number of wait states
depends on both clocks.

DFI interface
-------------

DFI signals
~~~~~~~~~~~

Each channel has its own DFI. Command and data signals have two phases per
controller cycle. Channel ``c``, phase ``p`` uses slice ``2*c + p`` of a
per-phase signal, and channel ``c`` uses slice ``c`` of a per-channel signal.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width per slice
     - Direction
     - Slice
     - Use
   * - ``dfi_cmd``
     - 5
     - out
     - phase
     - Decoded command code, NOP (0) when idle
   * - ``dfi_bg``, ``dfi_ba``
     - 2, 2
     - out
     - phase
     - Bank group and bank
   * - ``dfi_row``
     - 18
     - out
     - phase
     - Row of an ACT
   * - ``dfi_col``
     - 6
     - out
     - phase
     - Line within the row of a RD or WR
   * - ``dfi_bl16``
     - 1
     - out
     - phase
     - 1 for BL16, 0 for BL32
   * - ``dfi_half``
     - 1
     - out
     - phase
     - Half of the line of a BL16 burst (0 for bytes 0 to 31)
   * - ``dfi_ap``
     - 1
     - out
     - phase
     - Auto-precharge on a RD or WR
   * - ``dfi_ma``, ``dfi_op``
     - 8, 8
     - out
     - phase
     - Mode-register address and value of MRW, address of MRR
   * - ``dfi_wrdata``
     - 128
     - out
     - phase
     - Write data of one data slot
   * - ``dfi_wrdata_be``
     - 16
     - out
     - phase
     - Byte enables of the slot (1 = byte written)
   * - ``dfi_wrdata_en``
     - 1
     - out
     - phase
     - The phase carries write data
   * - ``dfi_rddata_en``
     - 1
     - out
     - phase
     - Read data is expected for this slot
   * - ``dfi_rddata``
     - 128
     - in
     - phase
     - Returned read beat
   * - ``dfi_rddata_valid``
     - 1
     - in
     - phase
     - The phase carries a returned beat
   * - ``dfi_reset_n``
     - 1
     - out
     - channel
     - DRAM reset, active low
   * - ``dfi_init_start``, ``dfi_init_complete``
     - 1, 1
     - out, in
     - channel
     - Initialization and frequency-change handshake
   * - ``dfi_frequency``
     - 2
     - out
     - channel
     - Rate code of the target rate (0 = 6400, 1 = 3200, 2 = 1600)
   * - ``dfi_lp_req``, ``dfi_lp_ack``
     - 1, 1
     - out, in
     - channel
     - Low-power handshake
   * - ``dfi_lp_wakeup``
     - 4
     - out
     - channel
     - Power state being entered (PD 1, SR 2, SRPD 3, DS 4)
   * - ``dfi_phyupd_req``, ``dfi_phyupd_ack``
     - 1, 1
     - in, out
     - channel
     - PHY-requested update
   * - ``dfi_ctrlupd_req``, ``dfi_ctrlupd_ack``
     - 1, 1
     - out, in
     - channel
     - Controller-requested update
   * - ``dfi_retrain_req``, ``dfi_retrain_ack``
     - 1, 1
     - out, in
     - channel
     - Retraining request after oscillator drift
   * - ``dfi_wck_en``
     - 1
     - out
     - channel
     - WCK kept running

Both channels run their initialization and frequency-change handshakes in
lockstep, because the PHY changes both channels' clocks together.

Commands
~~~~~~~~

Fields that a command does not use carry no meaning.

.. list-table::
   :header-rows: 1

   * - Code
     - Command
     - Fields
     - Meaning
   * - 0
     - NOP
     -
     - No command
   * - 1
     - ACT
     - bg, ba, row
     - Activate. It occupies its phase and the next one, which carries NOP
       (ACT-2 on the pins).
   * - 2
     - RD
     - bg, ba, col, bl16, half, ap
     - Read
   * - 3
     - WR
     - bg, ba, col, bl16, half, ap
     - Write
   * - 4
     - PRE
     - bg, ba
     - Precharge one bank
   * - 5
     - PREA
     -
     - Precharge all banks
   * - 6
     - REFAB
     -
     - All-bank refresh
   * - 7
     - REFPB
     - bg, ba
     - Per-bank refresh
   * - 8
     - RFMPB
     - bg, ba
     - Per-bank refresh management
   * - 9
     - MRW
     - ma, op
     - Mode-register write
   * - 10
     - MRR
     - ma
     - Mode-register read
   * - 11
     - CASWS
     -
     - CAS with WCK sync
   * - 12, 13
     - PDE, PDX
     -
     - Power-down entry and exit
   * - 14, 15
     - SRE, SRX
     -
     - Self-refresh entry and exit
   * - 16, 17
     - DSE, DSX
     -
     - Deep-sleep entry and exit
   * - 18, 19
     - ZQSTART, ZQLATCH
     -
     - ZQ calibration start and latch
   * - 20
     - OSCSTART
     -
     - Start the WCK-DQ interval oscillator

A command is legal only where the timing parameters of the active profile and
the power state allow it. Every timing parameter is a minimum distance in CK
between two commands (see `Timing parameters`_). In power-down and SR
power-down only PDX is legal, in deep sleep only DSX. In self-refresh only
SRX, PDE, DSE, MRW and MRR are legal. An MRW in self-refresh may write any set
point register, MR16 included.

A RD or WR needs WCK in sync. The controller issues CASWS at least tWCKENL CK
before the access and keeps ``dfi_wck_en`` high from the CASWS on. While
traffic flows WCK stays on. After PWR_WCK_IDLE cycles with no data transfer
the controller drops ``dfi_wck_en``, and the next access starts with a CASWS
again.

Phases and rates
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Rate
     - CK
     - CK per cycle
     - Phases used
     - CK ``n`` of the DRAM
   * - 6400 MT/s
     - 800 MHz
     - 2
     - 0 and 1
     - Phase ``p`` of cycle ``m`` is CK ``2m + p``
   * - 3200 MT/s
     - 400 MHz
     - 1
     - 0
     - Phase 0 of cycle ``m`` is CK ``m``
   * - 1600 MT/s
     - 200 MHz
     - 1/2
     - 0 of alternate cycles
     - Phase 0 of cycle ``2m`` is CK ``m``

At 1600 MT/s every command and data slot lies on phase 0 of a cycle of the same
parity as the first command after the rate took effect. Unused phases carry NOP
with every enable low. The second half of an ACT takes the next CK, which is
phase 0 of the next cycle for an ACT on phase 1 at 6400 MT/s, phase 0 of the
next cycle at 3200 MT/s and phase 0 two cycles later at 1600 MT/s.

In one cycle the controller issues at most one column command (RD, WR or the
CASWS that precedes them) and one row or maintenance command. The row command never targets
the bank of the column command. MRR, MRW, PREA, REFAB, ZQ and power-state
commands go only in cycles without a column command.

Issue pipeline
~~~~~~~~~~~~~~

The scheduler picks the commands of a cycle in the cycle before and holds them
in an issue register. A command issues in the cycle in which the issue
register holds it, and it shows on the DFI one cycle later, so a pick reaches
the DFI two cycles after it is made. Every unit that follows the commands
(timing engine, queues, regulator tokens, read return space, refresh, power
manager, switch sequencer and counters) takes them from the issue register.

The timing readiness that a pick reads is for the cycle in which the command
will issue. At 6400 MT/s a parameter that expires in the middle of that cycle
allows phase 1 only. At 1600 MT/s the scheduler picks only in the cycle before
a cycle that carries a CK edge. The readiness includes every command issued
before the one in the issue register, and the register adds these rules for
the cycle after it:

- A command held with a bank (ACT, PRE, RD, WR, REFPB, RFMPB) blocks every
  command to that bank. Its other effects follow the timing parameters
  exactly: tCCD and tWTR by bank group, tRTW, the data slots at the device
  and at the DFI, tRRD, the four-activate window counted with the held ACT,
  tpbR2pbR, tpbR2act and the second CK of an ACT. A RD to another bank group
  therefore follows a held BL32 RD in the next cycle at 6400 MT/s wherever
  tCCD_S is 2 CK, which pairs the halves of the two bursts.
- A command held without a bank (PREA, REFAB, MRW, MRR, CASWS, ZQ, OSCSTART
  and power-state commands) blocks every command.
- Any held command blocks every command without a bank.
- A bank held in the issue register, or held there in the cycle before, is
  not picked for a queued request, because the stage-1 candidates of that
  bank predate the command.
- A RD is picked only while the read return buffer keeps a free line beside a
  RD held in the issue register.

Commands that do not come from the pick take the same pipeline or wait for
an empty register. The power manager decides a power-state command only in a
cycle whose issue register is empty and holds the scheduler in that cycle, and
the command then issues from its own register in the next cycle, unless it is
an entry and a wake or a refresh tick appears in that cycle. An update
window (``dfi_ctrlupd_req`` or ``dfi_phyupd_ack``) begins only from a cycle
whose issue register is empty, with the scheduler held. The start of a
frequency change (``dfi_init_start``) also waits for an empty issue register,
and the channels are in self-refresh then, where nothing is picked. The
scheduler's clock stays on while the issue register holds a command.

Data bus
~~~~~~~~

One data slot is one CK of the data bus, 16 bytes, carried on one DFI phase
as given by the table above. A burst whose command is at CK ``t`` uses these
slots, where ``L`` is PHYWRDATA for a write and PHYRDEN for a read at the DFI
(WL and RL at the device).

.. list-table::
   :header-rows: 1

   * - Burst
     - Slots
     - Bytes of the line
   * - BL32
     - ``t+L``, ``t+L+1``, ``t+L+4``, ``t+L+5``
     - 0 to 15, 16 to 31, 32 to 47, 48 to 63
   * - BL16
     - ``t+L``, ``t+L+1``
     - ``32*half`` to ``32*half+15``, then the next 16 bytes

Byte ``i`` of a slot is bits ``[8*i +: 8]`` of ``dfi_wrdata`` or
``dfi_rddata``, and bit ``i`` of ``dfi_wrdata_be``. The gap of two slots in the
middle of a BL32 burst can carry a half of a burst to another bank group. Two
transfers never use one slot. The controller drives ``dfi_wrdata_en`` for each
write slot and ``dfi_rddata_en`` for each expected read slot. An MRR expects
the two slots of a BL16 burst at PHYRDEN, and the PHY returns the 8-bit
mode-register value in byte 0 of the first of them.

Read return
~~~~~~~~~~~

The PHY returns one 128-bit beat for every slot that had ``dfi_rddata_en``,
in slot order, with ``dfi_rddata_valid``. It returns at most two beats per
cycle, on phase 0 and then phase 1, so a single beat in a cycle is on phase 0.
A beat comes no earlier than the cycle after its enable and at most 16 cycles
after it. The controller reserves a line in the channel's read return buffer
before it issues a read, so returned data is never dropped and
``dfi_rddata_valid`` has no back-pressure.

Handshakes
~~~~~~~~~~

All DFI handshakes are level based and run per channel.

.. list-table::
   :header-rows: 1

   * - Handshake
     - Sequence
   * - Initialization
     - After reset the controller holds ``dfi_init_start`` and
       ``dfi_reset_n`` low. It raises ``dfi_init_start`` with
       ``dfi_frequency`` set to the boot rate, the PHY raises
       ``dfi_init_complete``, and the controller drops ``dfi_init_start``.
   * - Frequency change
     - With the DRAM in self-refresh the controller sets ``dfi_frequency`` to
       the target rate and raises ``dfi_init_start``. The PHY drops
       ``dfi_init_complete``, relocks and raises it again. The controller then
       drops ``dfi_init_start``.
   * - Low power
     - After an entry command (PDE, SRE or DSE) the controller raises
       ``dfi_lp_req`` with ``dfi_lp_wakeup``. The PHY may answer with
       ``dfi_lp_ack``. Before the exit command the controller drops
       ``dfi_lp_req`` and the PHY drops ``dfi_lp_ack``.
   * - PHY update
     - The PHY raises ``dfi_phyupd_req``. The controller brings a parked
       device back to ACTIVE (see Power states), stops issuing, waits
       until no data is in flight and raises ``dfi_phyupd_ack``. While a
       refresh is near or urgent (see Refresh), the controller first pays
       one refresh before it stops issuing. A refresh that turns near while
       the controller waits for the idle bus makes it resume issuing and pay
       the refresh before it stops again. The PHY drops
       the request, then the controller drops the acknowledge and resumes.
   * - Controller update
     - PHY_CTRLUPD + 2 cycles after the previous controller update began
       (PHY_CTRLUPD cycles after INIT_DONE for the first) the controller
       brings a parked device back to ACTIVE, stops issuing, waits until the
       bus is idle and raises ``dfi_ctrlupd_req``. A refresh that is near or
       urgent is paid first, as for a PHY update. The PHY raises
       ``dfi_ctrlupd_ack``, the controller drops the request and the PHY drops
       the acknowledge. Traffic resumes after that. An update begins in the cycle
       in which the controller stops issuing for it, after any near refresh
       has been paid.
   * - Retraining
     - The controller raises ``dfi_retrain_req`` and holds it until
       ``dfi_retrain_ack`` rises, then drops it.

When the PHY leaves a handshake unanswered for HS_TIMEOUT cycles, the
controller sets STATUS.HS_TIMEOUT and INT_STATUS.HS_TIMEOUT and keeps waiting.
Every answer of the PHY is timed, including the drop of ``dfi_phyupd_req``
that ends its window and the drop of ``dfi_ctrlupd_ack``. The low-power
handshake is the exception, because the controller does not need its answer.
A missing ``dfi_lp_ack`` sets the status bit, and entry and exit go on without
it. A HS_TIMEOUT of 0 reports nothing, and the low-power handshake then does
not wait for ``dfi_lp_ack`` at all, so ``dfi_lp_req`` can last one cycle.

Registers
---------

Access rules
~~~~~~~~~~~~

All registers are 32 bits wide at byte addresses on the APB port and little
endian. Unlisted bits read 0 and ignore writes. The access types are RW, RO,
W1C (write 1 to clear) and W1P (write 1 for a one-cycle pulse, reads 0). A
reset value not given is 0.

A write to a quiescent-only register while any request sits in a port or a
queue (STATUS.QUIESCENT = 0) is refused with PSLVERR and has no effect. An AW,
AR or W transfer held in a port's slice counts from the cycle after its
handshake, and so do W beats that wait there for their AW. Rate
profiles are shadow copies, which the sequencer loads at initialization and at
a switch to that profile. Every other configuration write applies at once,
from the next command picked.

These transfers are refused with PSLVERR and have no effect: an unmapped
address (any address with bits 1:0 other than 0 is unmapped), a write to a RO
register, a write with ``pstrb`` other than 4'hF, any access while the ``clk``
domain is in reset, a refused PORT_CAP value, a latency outside its limits
(see `Rate profiles`_), and a write to a profile while the sequencer is
loading it.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Applies
   * - 0x0000
     - ID
     - RO
     -
   * - 0x0004
     - CTRL
     - W1P
     - at once
   * - 0x0008
     - STATUS
     - RO
     -
   * - 0x000C
     - INT_STATUS
     - W1C
     - at once
   * - 0x0010
     - INT_ENABLE
     - RW
     - at once
   * - 0x0014
     - SWITCH
     - RW, W1P
     - at once
   * - 0x0018
     - INIT_CFG
     - RW
     - at initialization
   * - 0x001C
     - INIT_TRESET
     - RW
     - at initialization
   * - 0x0020
     - INIT_TWAIT
     - RW
     - at initialization
   * - 0x0024
     - HS_TIMEOUT
     - RW
     - at once
   * - 0x0100 to 0x0118
     - MAP_*
     - RW
     - quiescent-only
   * - 0x0200 to 0x020C
     - SCHED_*
     - RW
     - at once
   * - 0x0300 to 0x0310
     - REF_CTRL, REF_INTERVAL, REF_LIMITS, MR4_INTERVAL, RFM_RAA
     - RW
     - at once
   * - 0x0400 to 0x0418
     - PWR_*
     - RW
     - at once
   * - 0x0480 to 0x048C
     - PHY_*
     - RW
     - at once
   * - 0x0500 to 0x0508
     - GOV_*
     - RW
     - at once
   * - 0x0800 + 0x40 x port
     - PORT_* (per port)
     - RW
     - at once
   * - 0x1000 + 0x100 x profile
     - PROF_* (profile 0 = 6400, 1 = 3200, 2 = 1600)
     - RW
     - at initialization or at a switch to the profile
   * - 0x2000 + 0x20 x port
     - CNT_* (per port)
     - RO
     -
   * - 0x2200 + 0x20 x channel
     - CNT_RES_* (per channel)
     - RO
     -
   * - 0x2300 to 0x2308
     - CNT_SWITCHES, CNT_BLACKOUT_MAX, CNT_CTRL
     - RO, W1P
     -

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - ID
     - 31:0
     -
     - RO
     - 0x434E0100
     - Block identification
   * - CTRL
     - 0
     - INIT_START
     - W1P
     -
     - Starts initialization. Ignored once initialization has started, until
       the next ``clk`` reset.
   * - STATUS
     - 0
     - INIT_DONE
     - RO
     -
     - Initialization is complete
   * -
     - 1
     - SWITCH_BUSY
     - RO
     -
     - A switch runs, from its preparation to its swap
   * -
     - 3:2
     - RATE
     - RO
     -
     - Active rate (0 = 6400, 1 = 3200, 2 = 1600)
   * -
     - 4
     - QUIESCENT
     - RO
     -
     - No request in any port, port slice or queue
   * -
     - 5
     - MR4_ALARM
     - RO
     -
     - The last MR4 code read on any channel is an alarm code. A code in range,
       or MR4_EN cleared, clears it.
   * -
     - 6
     - DRIFT
     - RO
     -
     - Oscillator drift past PHY_OSC_THRESH on any channel, until the first
       count after the retraining becomes the new baseline
   * -
     - 7
     - HS_TIMEOUT
     - RO
     -
     - A PHY handshake is unanswered past HS_TIMEOUT on any channel. The late
       answer clears it, and for the low-power handshake the next rise of
       ``dfi_lp_req``.
   * -
     - 9:8
     - PENDING_TARGET
     - RO
     -
     - Target of the held switch request
   * -
     - 10
     - PENDING
     - RO
     -
     - A switch request is held
   * - INT_STATUS
     - 4:0
     - INIT_DONE, SWITCH_DONE, MR4, DRIFT, HS_TIMEOUT
     - W1C
     -
     - Set on the rising edge of the source (bit 0 to bit 4 in this order),
       and kept until you clear it, also after the source has fallen
   * - INT_ENABLE
     - 4:0
     -
     - RW
     -
     - ``irq`` is the OR of INT_STATUS AND INT_ENABLE
   * - SWITCH
     - 1:0
     - TARGET
     - RW
     -
     - Rate to switch to
   * -
     - 8
     - REQ
     - W1P
     -
     - Requests a switch to TARGET. Ignored until INIT_DONE, and ignored
       when TARGET is 3.
   * - INIT_CFG
     - 1:0
     - BOOT_PROFILE
     - RW
     - 0
     - Profile used at initialization, written to set point 0
   * -
     - 5:4
     - FSP1_PROFILE
     - RW
     - 1
     - Profile written to set point 1 at initialization
   * - INIT_TRESET
     - 19:0
     -
     - RW
     - 200
     - Cycles ``dfi_reset_n`` stays low after the DFI init handshake
   * - INIT_TWAIT
     - 19:0
     -
     - RW
     - 2000
     - Least number of cycles from the release of ``dfi_reset_n`` to the first
       command. The boot timing set is loaded after them.
   * - HS_TIMEOUT
     - 15:0
     -
     - RW
     - 4096
     - Cycles before an unanswered PHY handshake is reported (0 = never, see
       `Handshakes`_)

Address map registers
~~~~~~~~~~~~~~~~~~~~~

These registers are quiescent-only. AW, AR and W ready stay low until
initialization is done, so you can program the map before any transfer is
accepted.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Reset
     - Description
   * - 0x0100
     - MAP_CH_MASK
     - 29:0
     - 0x00000004
     - Channel hash mask
   * - 0x0104
     - MAP_BG0_MASK
     - 29:0
     - 0x00000001
     - Bank group bit 0 hash mask
   * - 0x0108
     - MAP_BG1_MASK
     - 29:0
     - 0x00000002
     - Bank group bit 1 hash mask
   * - 0x010C
     - MAP_BA0_MASK
     - 29:0
     - 0x00000008
     - Bank bit 0 hash mask
   * - 0x0110
     - MAP_BA1_MASK
     - 29:0
     - 0x00000010
     - Bank bit 1 hash mask
   * - 0x0114
     - MAP_POS
     - 4:0 COL_LSB, 12:8 ROW_LSB
     - 5, 11
     - Lowest line address bit of the column and of the row
   * - 0x0118
     - MAP_CAPACITY
     - 30:0
     - 0x02000000
     - Capacity in 64-byte lines (reset 2 GiB)

Scheduler registers
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0200
     - SCHED_WMARK
     - 6:0
     - WR_HIGH
     - 16
     - Eligible writes that start a write batch
   * -
     -
     - 14:8
     - WR_LOW
     - 4
     - Eligible writes at which a write batch ends
   * - 0x0204
     - SCHED_BATCH
     - 7:0
     - RD_MIN
     - 8
     - Minimum read batch, column commands
   * -
     -
     - 15:8
     - RD_MAX
     - 64
     - Maximum read batch
   * -
     -
     - 23:16
     - WR_MIN
     - 8
     - Minimum write batch
   * -
     -
     - 31:24
     - WR_MAX
     - 32
     - Maximum write batch
   * - 0x0208
     - SCHED_STARVE
     - 11:0
     -
     - 1024
     - Age in cycles past which any request is starved
   * - 0x020C
     - SCHED_POLICY
     - 0
     - CLOSE_PAGE
     - 1
     - The last queued access to a bank carries auto-precharge
   * -
     -
     - 1
     - BG_INTERLEAVE
     - 1
     - Prefer a bank group other than that of the previous column command

Refresh registers
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0300
     - REF_CTRL
     - 0
     - ENABLE
     - 0
     - Refresh on
   * -
     -
     - 1
     - PER_BANK
     - 0
     - Per-bank refresh (REFPB) instead of all-bank refresh (REFAB)
   * -
     -
     - 2
     - MR4_EN
     - 0
     - Periodic MR4 reads scale the interval
   * -
     -
     - 3
     - RFM_EN
     - 0
     - Refresh management on
   * - 0x0304
     - REF_INTERVAL
     - 15:0
     -
     - 1560
     - Cycles between refresh commands at the nominal MR4 rate
   * - 0x0308
     - REF_LIMITS
     - 3:0
     - DEBT_LIMIT
     - 8
     - Refresh commands that can be postponed
   * -
     -
     - 11:8
     - CREDIT
     - 8
     - Refresh commands that can be pulled in
   * - 0x030C
     - MR4_INTERVAL
     - 23:0
     -
     - 400000
     - Cycles from the MRR of one MR4 read to the request of the next
       (0 = no reads). A non-zero value must be at least C(tMRR) at every rate
       in use (see `Refresh`_).
   * - 0x0310
     - RFM_RAA
     - 7:0
     - IMT
     - 64
     - Activation count that requests RFM for a bank
   * -
     -
     - 15:8
     - MMT
     - 192
     - Activation count that blocks ACT to a bank
   * -
     -
     - 23:16
     - REF_DEC
     - 32
     - Count removed by a refresh of the bank
   * -
     -
     - 31:24
     - RFM_DEC
     - 64
     - Count removed by an RFM of the bank

Power and PHY registers
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0400
     - PWR_CTRL
     - 0
     - PD_EN
     - 0
     - Power-down on
   * -
     -
     - 1
     - SR_EN
     - 0
     - Self-refresh on
   * -
     -
     - 2
     - SRPD_EN
     - 0
     - Self-refresh power-down on
   * -
     -
     - 3
     - DS_EN
     - 0
     - Deep sleep on
   * -
     -
     - 4
     - CG_EN
     - 0
     - Clock gating of the scheduler and the shadow copy on
   * - 0x0404
     - PWR_PD_IDLE
     - 15:0
     -
     - 64
     - Idle cycles before power-down
   * - 0x0408
     - PWR_SR_IDLE
     - 23:0
     -
     - 20000
     - Idle cycles before self-refresh
   * - 0x040C
     - PWR_SRPD_IDLE
     - 23:0
     -
     - 4000
     - Cycles in self-refresh before SR power-down
   * - 0x0410
     - PWR_DS_IDLE
     - 23:0
     -
     - 400000
     - Cycles in SR power-down before deep sleep
   * - 0x0414
     - PWR_WAKE
     - 11:0
     - WAKE_AGE
     - 0
     - Age of the oldest request that wakes the device (0 wakes at once)
   * -
     -
     - 19:16
     - WAKE_COUNT
     - 1
     - Queued requests that wake the device
   * - 0x0418
     - PWR_WCK_IDLE
     - 11:0
     -
     - 32
     - Cycles without data before WCK stops, counted from the end of the last
       data at the device (RL or WL after its command) and, after a CASWS,
       from the end of its tWCKENL. A RD, WR or CASWS restarts the count, which
       also runs while an access waits for its own timing after its CASWS.
   * - 0x0480
     - PHY_CTRLUPD
     - 23:0
     -
     - 0
     - Interval of the controller updates (0 = off). Updates with nothing in
       their way begin PHY_CTRLUPD + 2 cycles apart (see `Handshakes`_).
   * - 0x0484
     - PHY_OSC_INTERVAL
     - 23:0
     -
     - 0
     - Cycles from one OSCSTART to the next (0 = off). When the count of a
       run has not returned by then, the next OSCSTART waits for it (see
       `PHY maintenance`_).
   * - 0x0488
     - PHY_OSC_THRESH
     - 15:0
     -
     - 16
     - Drift in oscillator counts that requests retraining
   * - 0x048C
     - PHY_OSC_RUNTIME
     - 15:0
     -
     - 256
     - Cycles of the oscillator run, from OSCSTART to the MRR of MR35

Governor registers
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0500
     - GOV_CTRL
     - 0
     - ENABLE
     - 0
     - Rate governor on
   * -
     -
     - 2:1
     - FLOOR
     - 2
     - Slowest rate code the governor may choose
   * -
     -
     - 4:3
     - CEILING
     - 0
     - Fastest rate code the governor may choose
   * -
     -
     - 8:5
     - QUIET_WINDOWS
     - 4
     - Quiet windows in a row before a step down (0 acts as 1)
   * - 0x0504
     - GOV_WINDOW
     - 15:0
     -
     - 10000
     - Window length in cycles
   * - 0x0508
     - GOV_THRESH
     - 7:0
     - LOW
     - 16
     - Busy data slots per 256 below which a window is quiet
   * -
     -
     - 15:8
     - HIGH
     - 160
     - Busy data slots per 256 above which the rate steps up
   * -
     -
     - 22:16
     - QUEUE_HIGH
     - 32
     - Average entries of the fullest active copy above which the rate steps
       up

Port registers
~~~~~~~~~~~~~~

Port ``p`` has its block at 0x0800 + 0x40 x ``p``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Description
   * - +0x00
     - PORT_CLASS
     - 0
     - GUARANTEED
     - 0
     - Guaranteed class (best-effort when 0)
   * -
     -
     - 1
     - LAT_CRIT
     - 0
     - Latency-critical port
   * -
     -
     - 2
     - HARD_LIMIT
     - 0
     - A port with less than one line of tokens is not served
   * - +0x04
     - PORT_RD_RATE
     - 15:0
     -
     - 0x8000
     - Read tokens, lines per cycle x 65536
   * - +0x08
     - PORT_RD_BURST
     - 7:0
     -
     - 64
     - Read bucket size in lines
   * - +0x0C
     - PORT_WR_RATE
     - 15:0
     -
     - 0x8000
     - Write tokens, lines per cycle x 65536
   * - +0x10
     - PORT_WR_BURST
     - 7:0
     -
     - 64
     - Write bucket size in lines
   * - +0x14
     - PORT_AGE_BOUND
     - 11:0
     -
     - 512
     - Age in cycles past which a latency-critical request is urgent
   * - +0x18
     - PORT_CAP
     - 6:0, 14:8
     - RD_CAP, WR_CAP
     - ``CAP_RESET``, clamped to the queue depth
     - Read and write entries the port may hold per channel in each queue
       copy

A PORT_CAP write is refused with PSLVERR when RD_CAP or WR_CAP is 0, RD_CAP
exceeds ``RQ_DEPTH``, WR_CAP exceeds ``WQ_DEPTH``, or 2 x channels x RD_CAP + 64
exceeds 128. With the reset values the large build has caps of 16 and 16 and
the small build 32 and 16.

Rate profiles
~~~~~~~~~~~~~

Profile ``n`` has its block at 0x1000 + 0x100 x ``n``. Profile 0 holds the
6400 MT/s settings, profile 1 those of 3200 MT/s and profile 2 those of
1600 MT/s.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Description
   * - +0x00 + 4 x ``i``
     - PROF_TP[``i``], ``i`` = 0 to 35
     - 15:0
     - Timing parameter ``i``. Reset 0, except PHYRDEN and PHYWRDATA (see
       below).
   * - +0xA0
     - PROF_CTRL
     - 0 COMMIT
     - The profile is complete. Reset 0.
   * - +0xC0 + 4 x ``k``
     - PROF_MR[``k``], ``k`` = 0 to 15
     - 7:0 OP, 15:8 MA, 31 VALID
     - Mode-register value written at set-up of the profile

You clear COMMIT before you rewrite a profile and set it when the profile is
complete. An initialization or a switch to a profile with COMMIT = 0 waits
until it is set, and STATUS.PENDING shows the wait. While the sequencer copies
a profile (from the start of its timing-set load to its last mode-register
write), writes to PROF_TP, PROF_MR and PROF_CTRL of that profile are refused
with PSLVERR. You can rewrite any other profile at any time.

RL, WL, PHYRDEN and PHYWRDATA (PROF_TP[28] to PROF_TP[31]) are at most 54 CK.
The timing engine books the data slots of every burst in maps that reach 64 CK
ahead, one for the device and one for the DFI, and the PHY interface marks its
read enables in a ring of the same length. The maps keep 10 CK for the
burst's length, its phase and the pick's look-ahead of one cycle, so a
larger latency could never be booked and no column command would issue. A
write of a larger value (bits 15:0) to one of these registers is refused with
PSLVERR and leaves the register unchanged. The read return buffer does not
set this limit, because each read reserves its line before it issues, so its
size bounds only the reads in flight.

PHYRDEN and PHYWRDATA also have a lower limit per profile, because the PHY
interface marks a read enable from the cycle after the command and fetches
write data from its RAM in the two cycles after it. A shorter PHYRDEN would
lose the enable, so the read's data would never return, and a shorter
PHYWRDATA would send write data late. A write below the limit is refused in
the same way. PHYRDEN and PHYWRDATA reset to their lower limits, and every
other parameter to 0.

.. list-table::
   :header-rows: 1

   * - Profile
     - PHYRDEN
     - PHYWRDATA
     - RL, WL
   * - 0 (6400 MT/s)
     - 2 to 54 CK
     - 4 to 54 CK
     - 0 to 54 CK
   * - 1 (3200 MT/s)
     - 1 to 54 CK
     - 2 to 54 CK
     - 0 to 54 CK
   * - 2 (1600 MT/s)
     - 1 to 54 CK
     - 1 to 54 CK
     - 0 to 54 CK

Timing parameters
~~~~~~~~~~~~~~~~~

Every parameter is a minimum number of CK between two commands, unless the
table says otherwise. Nothing is taken from JEDEC tables. The values used by
the tests are recorded in the README.

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - From, to
   * - 0
     - tRCD
     - ACT to RD or WR of the same bank
   * - 1
     - tRPpb
     - PRE (or auto-precharge) to ACT of the same bank
   * - 2
     - tRPab
     - PREA to ACT of any bank
   * - 3
     - tRAS
     - ACT to PRE of the same bank
   * - 4
     - tRC
     - ACT to ACT of the same bank
   * - 5
     - tRRD
     - ACT to ACT of different banks
   * - 6
     - tFAW
     - Window that holds at most four ACTs
   * - 7
     - tCCD_S
     - RD to RD or WR to WR, different bank group
   * - 8
     - tCCD_L
     - RD to RD or WR to WR, same bank group
   * - 9
     - tWTR_S
     - WR to RD, different bank group
   * - 10
     - tWTR_L
     - WR to RD, same bank group
   * - 11
     - tRTW
     - RD to WR, any bank
   * - 12
     - tRTP
     - RD to PRE of the same bank
   * - 13
     - tWRPRE
     - WR to PRE of the same bank
   * - 14
     - tRFCab
     - REFAB to any command
   * - 15
     - tRFCpb
     - REFPB to any command to that bank (ACT, REFPB)
   * - 16
     - tpbR2pbR
     - REFPB to REFPB of any bank
   * - 17
     - tpbR2act
     - REFPB to ACT of another bank
   * - 18
     - tMRW
     - MRW to MRW
   * - 19
     - tMRD
     - MRW to any other command
   * - 20
     - tMRR
     - MRR to any command
   * - 21
     - tZQLAT
     - ZQLATCH to any command
   * - 22
     - tCKE
     - Minimum time in power-down and SR power-down (PDE to PDX)
   * - 23
     - tXP
     - PDX to any command
   * - 24
     - tSR
     - Minimum time in self-refresh (SRE to SRX, SRE to PDE)
   * - 25
     - tXSR
     - SRX to any command
   * - 26
     - tXDSM
     - DSX to any command, in units of 16 CK
   * - 27
     - tCMDPD
     - Any command to PDE, SRE or DSE
   * - 28
     - RL
     - RD to the first data CK at the device
   * - 29
     - WL
     - WR to the first data CK at the device
   * - 30
     - PHYRDEN
     - RD or MRR to ``dfi_rddata_en`` of the first slot
   * - 31
     - PHYWRDATA
     - WR to ``dfi_wrdata`` of the first slot
   * - 32
     - tWCKENL
     - CASWS to RD or WR
   * - 33
     - tRFMpb
     - RFMPB to any command to that bank
   * - 34
     - tZQCAL
     - ZQSTART to ZQLATCH
   * - 35
     - tFC
     - MRW of MR16 (FSP-OP change) in self-refresh to SRX

An auto-precharge counts as a PRE of its bank at the point where the
precharge would be legal after the RD (tRTP) or WR (tWRPRE).

The register file checks only the latency limits above. You must also program
every profile so that:

* tRAS >= tRCD. With tRCD above tRAS, the PRE that a row miss needs is ready
  before the RD or WR of the row just opened, and a bank with requests to two
  rows is then opened and closed in turn with no RD or WR.
* PHYRDEN <= RL and PHYWRDATA <= WL. The controller stops WCK, counts the busy
  data slots of the governor and ends the last data transfer of a switch by the
  data slots at the device, so the DFI transfer of a burst must not come after
  its transfer at the device.

tRC can be below tRAS + tRPpb, because the timing engine keeps tRC, tRAS and
tRPpb each on its own. The rules that tie timing parameters to the refresh
settings are given in `Refresh`_ and `Frequency switch`_.

Mode registers
~~~~~~~~~~~~~~

The controller reads and writes these mode registers itself.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Use
   * - MR16
     - OP[1:0] FSP-WR, OP[3:2] FSP-OP
     - Set point written by other MRWs, and set point in operation (0 or 1).
       The sequencer writes MR16 itself with its other bits 0 and skips any
       MR16 entry of a profile list.
   * - MR4
     - OP[2:0]
     - Refresh-rate code, read by MRR every MR4_INTERVAL cycles
   * - MR35, MR36
     - OP[7:0]
     - WCK-DQ interval oscillator count, low and high byte, read by MRR
       PHY_OSC_RUNTIME cycles after OSCSTART

.. list-table::
   :header-rows: 1

   * - MR4 OP[2:0]
     - Refresh interval
     - Alarm
   * - 000
     - x4
     - yes (below the low temperature limit)
   * - 001
     - x4
     - no
   * - 010
     - x2
     - no
   * - 011
     - x1 (nominal)
     - no
   * - 100
     - x1/2
     - no
   * - 101, 110
     - x1/4
     - no
   * - 111
     - x1/4
     - yes (above the high temperature limit)

The mode-register list of a profile holds up to 16 MRW commands. The
sequencer writes the entries with VALID = 1 in index order, after setting
FSP-WR to the set point being prepared.

Operation
---------

Initialization
~~~~~~~~~~~~~~

After reset you program the profiles (with COMMIT), INIT_CFG, the address map
and the other settings, then write CTRL.INIT_START. Initialization waits until
the boot profile and the set-point-1 profile are committed. The sequencer then
runs on both channels in lockstep:

1. DFI initialization handshake with ``dfi_frequency`` at the boot rate.
2. ``dfi_reset_n`` stays low for INIT_TRESET cycles more and is released.
3. INIT_TWAIT cycles pass before the first command.
4. The boot profile's timing set becomes active.
5. MRW of MR16 with FSP-WR = 0 and FSP-OP = 0, then the boot profile's list.
6. MRW of MR16 with FSP-WR = 1 and FSP-OP = 0, then the list of the
   FSP1_PROFILE profile.
7. ZQSTART, tZQCAL and ZQLATCH.
8. In the cycle after the ZQLATCH issues, STATUS.INIT_DONE is set and
   STATUS.RATE shows the boot rate. In the next cycle INT_STATUS.INIT_DONE is
   set and AW, AR and W ready rise. tZQLAT after the ZQLATCH then holds the
   first command.

A SWITCH.REQ written before INIT_DONE is ignored, and the governor requests
nothing before INIT_DONE, so no switch starts during initialization.

Scheduling
~~~~~~~~~~

The scheduler issues from the active copy of each channel. A request becomes
eligible once every older request to the same line in its copy has issued. The
candidate order is, highest first:

1. starvation, for any request older than SCHED_STARVE cycles,
2. urgency, for a request of a LAT_CRIT port older than its PORT_AGE_BOUND,
3. regulator tier (high before low),
4. page hit,
5. age.

Reads and writes are served in batches. A write batch starts when the eligible
writes reach WR_HIGH. A batch ends at its maximum length, or for writes when
the eligible writes fall to WR_LOW. After its minimum length a batch also ends
when the other direction holds a starved, urgent or high-tier candidate and
this direction does not. It ends at once when this direction has nothing it
can issue and the other has. After its minimum length a write batch also ends
when, for three cycles, none of its writes has an open or opening row and none
can be activated. During a frequency-switch drain it ends when, for three
cycles, none of its writes can issue and none can be activated. Watermarks count eligible requests only. Within a batch the
scheduler prefers a bank group other than that of the previous column command
when BG_INTERLEAVE is set. When a batch has no row to open or close for its
own requests, and when it is within four commands of an end by length or
watermark, the scheduler opens rows for the other direction in banks where
the batch has no request, in row command slots that the batch leaves empty.
It does not do so during a frequency-switch drain.
With CLOSE_PAGE set, the last queued access to a bank carries auto-precharge,
and a bank with no queued work for its open row is precharged when another row
is needed.

While both queues stay full, the writes never fall to WR_LOW and stay above
WR_HIGH, so a read batch lasts about RD_MIN commands and a write batch about
WR_MAX commands. The ratio of RD_MIN to WR_MAX then sets the mix of reads and writes,
and their sum sets how often the bus turns around. For random reads and writes
at 2:1 on the 6400 MT/s set, program RD_MIN to 32 and WR_MAX to 16.

These rules are internal, but they bound what you see. No request waits
forever while the channel is in the active state, and a request older than
SCHED_STARVE takes precedence over younger requests that are not starved, as
far as the timing parameters allow.

Regulators
~~~~~~~~~~

Each port has one token bucket for reads and one for writes. A bucket count
is signed, in lines with 16 fraction bits.

* Every cycle the count grows by RATE / 65536 lines, and it never exceeds
  BURST lines. A smaller BURST written under traffic clamps the count at once.
* Every RD or WR command of the port, BL16 or BL32, on either channel, takes
  one line. Up to two lines per direction are taken in one cycle.
* A GUARANTEED port with a count of at least one line is in the high tier.
  Every other port is in the low tier.
* A port with HARD_LIMIT set and a count below one line is not served. It is
  meant for best-effort ports, and on a guaranteed port it caps the port at
  its rate.

Two kinds of request are served even while their port is held by the hard
limit, and the lines they take are charged as debt:

* a request in an active copy from the arming of a switch to its swap, so
  that the drain always completes,
* a request that another request of the same line is linked behind, so that
  the other port is never held up by this one.

The scheduler picks by a tier that is one or two cycles old, and the line of
a picked command is taken from the issue register in the cycle after the
pick, so a port can take a few lines more than its count. Let cycle t be the
last cycle whose count holds a whole line. Commands picked in cycles t - 1 to
t + 2 can still see a tier of at least one line, and their takes reach the
bucket in cycles t to t + 3, which the count of cycle t does not include yet.
With one column command per channel per cycle that is up to eight lines per
direction with two channels. A BURST of 0 written in cycle t clamps the one
line of the count away, so the stale tier alone can take the count to minus
eight lines. The debt therefore saturates at the queue depth times the
channel count plus eight lines, in both builds. Rates and bursts can be
rewritten under traffic. A port at rate 0 with HARD_LIMIT set is served only
through the two exceptions above.

Refresh
~~~~~~~

REF_INTERVAL is the spacing of refresh commands in controller cycles, so it
does not depend on the rate. With PER_BANK set, the refresh manager issues
REFPB and the banks take turns in index order, so you program the per-bank
interval. The interval is scaled by the MR4 code when MR4_EN is set, and
follows the nominal code while MR4_EN is clear. The first interval starts in
the cycle after the ZQLATCH of initialization, when INIT_DONE is set. A code
read from MR4 applies from the third cycle after the cycle in which
``dfi_rddata_valid`` carries the first beat of its MRR data, for a faster and
a slower code alike. An MR4 read is in flight from the cycle in which its MRR
issues to the cycle in which its code applies, and while more than one read
is in flight, to the cycle in which the code of the last one applies. No
PDE issues from ACTIVE, no PHY-update window is granted and no controller
update begins while an MR4 read is in flight (see Power states and PHY
maintenance), so the rate never changes inside a power-down or an update
window.

Each interval adds one to the refresh debt of the channel. The debt counts
commands of the programmed kind, so with PER_BANK set it counts REFPB. The
commands lower it as follows.

.. list-table::
   :header-rows: 1

   * - Command
     - PER_BANK clear
     - PER_BANK set
   * - REFAB
     - 1
     - 16, a whole round of REFPB, because every bank is refreshed
   * - REFPB
     - not issued
     - 1

While traffic is pending the refresh manager postpones refresh until the
refresh becomes urgent, which is at DEBT_LIMIT unless the fallback below
applies. When the channel is idle it pulls refresh in, down to a debt of minus
CREDIT. While a frequency switch prepares it pulls nothing in, and the
sequencer pays the debt (see Frequency switch). A refresh that is not urgent
never takes the debt below minus CREDIT. An urgent refresh issues whatever the
debt, so it can go further. With PER_BANK set an urgent REFAB takes the debt
to its debt at issue less 16, which is DEBT_LIMIT - 18 at the least (minus 10
with DEBT_LIMIT 8), and an urgent REFPB to one below its urgent threshold.
With PER_BANK clear an urgent REFAB takes the debt down to one below
DEBT_LIMIT at the least. The lowest debt that the refresh manager's own
commands leave is therefore the lower of minus CREDIT and DEBT_LIMIT - 18 with
PER_BANK set, and the lower of minus CREDIT and DEBT_LIMIT - 1 with PER_BANK
clear. The refresh manager starts a REFAB with PER_BANK set only for an urgent
refresh. If it is no longer urgent before it issues, for example after a write
that clears MR4_EN, it waits until the debt is at least 16 - CREDIT, or
DEBT_LIMIT where DEBT_LIMIT + CREDIT is below 16, with its banks closed and
blocked, or it gives its place to a due MR4 read. The sequencer's refresh
before a switch can go further (see Frequency switch). With PER_BANK clear it
stays within CREDIT, because the rules below ask for DEBT_LIMIT + CREDIT of at
least two more than the self-refresh room of a switch. With PER_BANK set its
REFAB can leave the debt at minus 18, and its REFPB commands before
self-refresh entry take the debt down to the self-refresh threshold of the
switch or below it (see Frequency switch), also where that lies below minus
CREDIT. While the device is in self-refresh (SR, SRPD or DS) the debt is
frozen. It does not grow, because the device refreshes itself, and nothing
postponed before the entry is paid back. The freeze lasts until the device can
take a refresh again. An interval that ends in the cycle in which SRE issues
(the cycle before it shows on the DFI), or in any later cycle up to the first
one after SRX in which the timing engine would allow a REFAB to issue (tXSR
after the SRX), adds nothing to the debt. After the SRX of a switch that cycle
is at the latest the one in which the ZQLATCH issues, so the tZQLAT that
follows the ZQLATCH, which a REFAB must also wait for, is not frozen. The
interval timer runs on throughout, so the next interval can end in the cycle
after. No refresh is required between a self-refresh exit and the next entry,
because the power manager enters self-refresh only at a debt of zero or less
and the device refreshes itself while it is there. The timing engine counts
tXSR after the SRX of a switch with the timing set and rate in force before
the swap (see Timing and power-state rules under Formal proofs). The debt
never exceeds DEBT_LIMIT, also across a switch, as long as you keep to the
programming rules below.

A write that changes PER_BANK or REF_INTERVAL restarts the debt at zero and
starts a new interval, because the old count is in other units. A refresh
or RFM that has not issued yet is dropped, and a waiting MR4 read goes on.
Refresh postponed under the old setting is
not made up, and refresh pulled in is not credited, so you make such a change
while the channel is idle, which pulls the debt down to zero or below, or
while ENABLE is clear. Clearing ENABLE holds the debt at zero and drops a
refresh that has not issued its REF command, also one whose PRE or PREA has
issued. No command of that refresh is picked from the cycle in which the write
takes effect, as for a change of PER_BANK or REF_INTERVAL. MR4 reads and RFM
do not depend on ENABLE.

With PER_BANK set, per-bank refresh falls back to all-bank refresh when it
could fall behind. The urgent refresh is then a REFAB, which refreshes every
bank, pays a whole round and blocks every bank. The table gives the debt at
which refresh becomes urgent and its command. The rate is the one that the
last MR4 read gave, relative to the nominal rate of code 011. With MR4_EN
clear the rate is nominal.

.. list-table::
   :header-rows: 1

   * - PER_BANK
     - MR4 rate
     - Urgent at a debt of
     - Urgent command
   * - clear
     - any
     - DEBT_LIMIT
     - REFAB
   * - set, MR4_EN clear
     - nominal
     - DEBT_LIMIT
     - REFPB, or REFAB once the debt is above DEBT_LIMIT
   * - set, MR4_EN set
     - nominal or slower
     - DEBT_LIMIT - 3
     - REFPB, or REFAB once the debt is above DEBT_LIMIT - 3
   * - set, MR4_EN set
     - twice or four times nominal (codes 100 to 111)
     - DEBT_LIMIT - 2
     - REFAB

When refresh becomes urgent, the refresh manager drops an RFM or MR4 read
that has not issued yet, and a per-bank refresh that has not issued turns into
a REFAB where the table says so. The refresh starts at once. From the cycle
after the tick that made the refresh urgent, no ACT, RD or WR is issued to the
banks the refresh needs, which are its bank for REFPB and every bank for
REFAB. Its PRE or PREA, and then its REFPB or REFAB, issue as soon as the
timing parameters allow, ahead of any command the scheduler would pick for
those banks. Only the sequencer's commands go first. An urgent refresh wakes
the channel from power-down and stops a walk into self-refresh.

With MR4_EN set, the refresh manager reads MR4 every MR4_INTERVAL cycles. The
codes above scale the interval by a power of two. A scaled interval is
REF_INTERVAL shifted by that power and rounded down (24 cycles for 97 at a
quarter). Codes 000 and 111 also set STATUS.MR4_ALARM and INT_STATUS.MR4, and
the interval still follows the code. The interval of the MR4 reads runs from
the issue of one MRR to the request of the next. A read that has been
requested still issues after MR4_EN is cleared. The MR4 read starts ahead of
an RFM, and a due MR4 read takes the place of an RFM or of a refresh that is
not urgent, once its current command has issued. An MRR needs a cycle without a
column command and a free read slot, so once the MR4 read has waited 8 cycles
the scheduler issues no new RD, WR or CASWS until it has issued, as for the
oscillator reads (see PHY maintenance). The MRR then issues within this many
cycles of its request::

   T_MR4 = 12 + C(max(tWTR_L, tCCD_L, 6))

C(n) is defined in PHY maintenance. With the README's timing sets T_MR4 is 26
cycles at 6400 MT/s, 30 at 3200 MT/s and 42 at 1600 MT/s. The bound leaves
out an open PHY-update or controller-update window, an urgent refresh, which
drops the read and starts it again after its REF command, and the oscillator
and sequencer commands that issue meanwhile, each with its own spacing to the
next command. A read that falls due while the device is parked wakes it (see
Power states) and is requested once the device is active again, so it comes
later by up to T_EXIT of that section, which for deep sleep includes
16 x tXDSM. A read that falls due from the self-refresh entry of a switch to
its swap, or that is still waiting when that entry issues, is requested again
after the swap, and the bound counts from there. The self-refresh entry is
the sequencer's, so it can go ahead of a read that waits for its own timing.

No command issues for tMRR after an MRR, and an MR4 read requested by then
issues as soon as tMRR allows, ahead of every RD and WR. An MR4_INTERVAL below
C(tMRR) of the active rate therefore leaves the ports no data at all, which
sets the least value that the register table gives (12 cycles with the
README's timing sets, from 1600 MT/s).

With RFM_EN set, every bank has a rolling activation count that grows by one
per ACT. At IMT the refresh manager issues RFMPB to that bank. An RFM is not
urgent, so its PRE waits until the traffic of that bank leaves room for it
(tRTP or tWRPRE after the last RD or WR), and at the latest until an ACT to
the bank waits at MMT. A refresh of the bank (REFAB, or REFPB of that bank)
removes REF_DEC and an RFMPB removes RFM_DEC, never below zero. The counters
take each command one cycle after it
issued. An ACT to a bank issues only while its count, including an ACT to the
bank issued in the cycle before, is below MMT. A REFPB, REFAB or RFMPB lowers
the count that this rule sees two cycles after the command. From the start of
a switch's preparation to the swap, an RFM starts only for a bank that still
has requests in the active copy, and one that has not issued is dropped once
its bank has none, so that no RFMPB runs at the start of the blackout (see
`Frequency switch`_). While a switch is armed and the active copy is empty, no
RFM starts at all. A bank gets no ACT while it has no request, so the rule of
MMT is unchanged, and a bank whose ACT waits at MMT has a request and gets its
RFM. A dropped RFM is requested again once its bank has a request or the
switch has ended. While a switch is armed, its active copy holds requests and
the debt is above zero, a refresh goes ahead of an RFM whose bank is below
MMT, and such an RFM that has not issued gives up its place to the refresh.
An RFM to a bank at MMT keeps its place, because an ACT waits for it. With a
low IMT an RFM is wanted after nearly every ACT of the drain, and without this
rule the debt would be left to the self-refresh entry of the switch, inside
the blackout.

Refresh is near when the debt is above zero and at least the urgent
threshold minus 2^s, where s is 1 for MR4 code 100, 2 for codes 101 to 111
and 0 otherwise, so that refresh turns near one nominal interval before it
turns urgent at every rate. While refresh is near or urgent and the device
is active or in PD, no new PHY-update or controller-update window opens, and
no PDE issues (see Power states). A near refresh wakes the device from PD.
An update that waits makes the refresh manager pay refresh first (REFPB with
PER_BANK set, otherwise REFAB), also under traffic, until refresh is no
longer near. A power-down or window that started before refresh turned near
has therefore ended when it turns urgent, as long as it is shorter than
P_NEAR, which is REF_INTERVAL with MR4_EN clear and 4 x floor(REF_INTERVAL /
4) with MR4_EN set, and the urgent threshold is above 2^s.

The REF command of an urgent refresh issues at most W controller cycles after
the tick that made it urgent. In the formula, r is the number of CK per
controller cycle (2 at 6400 MT/s, 1 at 3200 MT/s and 1/2 at 1600 MT/s), and
ceil(t) stands for t / r rounded up to whole cycles, for a timing parameter t
in CK::

   W = 4 + X + U + max(ceil(max(tRAS, tRTP, tWRPRE)) + ceil(tRP) + 1, ceil(S))

.. list-table::
   :header-rows: 1

   * - Term
     - Value
     - What it covers
   * - 4
     -
     - The debt and job registers, and dropping an RFM or MR4 read that has
       not issued
   * - X
     - 0 when X_PD < P_NEAR and the urgent threshold is above 2^s, otherwise
       X_PD with PD_EN set and 0 without
     - A power-down entered just before the tick. X_PD is
       ceil(tCKE + tXP) + L + 3. The power-down lasts at least tCKE, and L
       is the time the PHY takes to drop ``dfi_lp_ack`` (at most HS_TIMEOUT
       cycles when HS_TIMEOUT is not 0).
   * - U
     - 0 when U_PHY < P_NEAR and the urgent threshold is above 2^s,
       otherwise U_PHY
     - U_PHY is the longest time, set by the PHY, that PHY-requested and
       controller-requested update windows hold the command bus within one
       refresh interval
   * - max(tRAS, tRTP, tWRPRE)
     -
     - From the last ACT, RD or WR to the refresh's banks, all issued no
       later than the tick, to its PRE or PREA
   * - tRP
     - tRPpb for REFPB, tRPab for REFAB
     - From the PRE or PREA to the REF command
   * - 1
     -
     - The step from the PRE request to the REF request
   * - S
     - max(tpbR2pbR, tRFMpb, tMRR) for REFPB, max(tRFCab, tRFMpb, tMRR) for
       REFAB with PER_BANK clear, max(tRFCpb, tRFMpb, tMRR) for REFAB with
       PER_BANK set
     - The previous refresh command, an RFMPB issued before the refresh
       started (to the same bank for REFPB), and an MR4 or oscillator read

The terms add up causes that can follow each other, so W is an upper bound,
not a typical wait. W_PB is W for REFPB and W_AB is W for REFAB, with
PER_BANK as programmed. P is REF_INTERVAL, or REF_INTERVAL / 4 with MR4_EN
set, the shortest interval the MR4 codes produce.

The debt stays within DEBT_LIMIT only if an urgent refresh ends before the
tick that would raise the debt above DEBT_LIMIT. You must therefore program

* with PER_BANK clear, W_AB < P,
* with PER_BANK set and MR4_EN clear, W_PB < REF_INTERVAL,
* with PER_BANK and MR4_EN set, W_PB < REF_INTERVAL,
  W_AB <= 3 x floor(REF_INTERVAL / 4), and DEBT_LIMIT of at least 3.

Self-refresh adds no rule of its own, because the power manager enters it
only at a debt of zero or less, and no interval adds to the debt before a
refresh can issue after the exit.

In the third rule, tRFCab is left out of S, because a REFAB with PER_BANK set
comes at least 13 intervals after the previous one (the previous REFAB lowered
the debt by 16), so you must also keep 13 x REF_INTERVAL / 4 above
ceil(tRFCab). The self-refresh entry of a switch follows the sequencer's own
rule (see Frequency switch).

A frequency switch adds two rules. The self-refresh room of `Frequency
switch`_ (step 4) must be at most 15, because the sequencer counts no more,
so tXSR plus tZQLAT of every profile plus 16 cycles must fit in 15 intervals
of P. With PER_BANK clear, DEBT_LIMIT + CREDIT must be at least the room plus
2, so that the sequencer can pull the debt down to two below the
self-refresh threshold within CREDIT before the blackout starts. With
PER_BANK set, DEBT_LIMIT must be at least the room minus 1, so that the
threshold is at least minus 1 and a REFAB from a debt of minus 2 takes the
debt two below it. Otherwise a refresh of step 4 falls inside the blackout,
which then exceeds its budget.

An MR4 read that returns a faster code keeps the part of the running interval
that has passed. The count of whole cycles that have passed in it, up to the
end of the cycle in which the code applies, is halved, rounded down, once for
each doubling of the rate, and the tick comes when that count reaches the new
interval. An interval that ends in the cycle in which a code applies still
ends at the old rate, for a faster and a slower code alike. The next tick at
the new rate can therefore come in the cycle after the code applies, though
never less than REF_INTERVAL / 4 after the tick before. A read
that returns a slower code keeps the cycles of the running interval that have
passed, so the tick comes when they reach the longer interval. With PER_BANK clear
an urgent REFAB issues within W_AB < P of its tick, so before the next tick at
any code. With PER_BANK set, a faster code turns an urgent REFPB that has not
issued into a REFAB, and that REFAB may wait for tRFCpb of a REFPB that issued
just before the code applied, which S of W_AB includes. Below the faster codes
the threshold of DEBT_LIMIT - 3 leaves the REFAB three intervals of
REF_INTERVAL / 4 after the first tick at the new rate, and at the faster codes
the threshold of DEBT_LIMIT - 2 leaves an urgent REFAB three such intervals
after the tick that made it urgent, so the third rule above covers both. A
DEBT_LIMIT of at least 3 keeps the threshold at zero or above, so the debt of
zero at the start of refresh leaves the same room. No power-down or update
window is open when a code applies, so each runs at one rate from start to
end, and the terms X and U of W hold at every code.

The README's timing sets keep every rule with power-down, self-refresh,
update windows, oscillator runs and MR4 reads enabled. With per-bank refresh
every 97 cycles, DEBT_LIMIT and CREDIT of 8 and MR4_EN set, W_PB and W_AB are
60 cycles at every rate, against 97 and 72, X_PD is at most 13 + L against
P_NEAR = 96, and the urgent thresholds 5, 6 and 6 are above 1, 2 and 4. L
must therefore stay below 83 cycles and update windows of the PHY below 96
cycles. The room of a switch is 6 intervals at every target rate.

Power states
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Entered from
     - Entry
     - Exit
     - Enabled by, timer
   * - PD (active or precharge power-down)
     - ACTIVE
     - PDE
     - PDX, then tXP
     - PD_EN, PWR_PD_IDLE idle cycles
   * - SR (self-refresh)
     - ACTIVE with all banks closed
     - PREA if needed, then SRE
     - SRX, then tXSR
     - SR_EN, PWR_SR_IDLE idle cycles
   * - SRPD (SR power-down)
     - SR
     - PDE
     - PDX to SR
     - SRPD_EN, PWR_SRPD_IDLE cycles in SR
   * - DS (deep sleep)
     - SR
     - DSE (from SRPD, PDX first)
     - DSX to SR, then tXDSM
     - DS_EN, PWR_DS_IDLE cycles in SRPD

A channel is idle when both its queue copies are empty, no oscillator run is
open and no refresh, MR4 read, update or oscillator read is due. The idle
timers run only while the channel is idle, each from the entry of the state
before. A refresh is due while the debt is above zero or the refresh is near
or urgent (see Refresh), and in PD only while it is near or urgent, so the
idle timer of SR runs on in PD at a debt above zero. A refresh that the idle channel pulls in, taken at a
debt of zero or less, is never due for the idle timers. It restarts no timer
and does not hold an entry back, and an entry drops it until the next wake.
No PDE issues from ACTIVE while a refresh is due, and none from the cycle in
which the MRR of an MR4 read issues to the cycle in which its code applies,
so the refresh rate never changes inside a power-down. Power-down is active
power-down when a bank is open and precharge power-down otherwise. From PD
the device goes to SR by way of PDX.

New traffic, a PHY or controller update and a switch bring the device back
to ACTIVE, paying every exit time. A refresh wakes the device from PD once it
is near or urgent (see Refresh), and a refresh that is due but not yet near
leaves the device in PD. The self-refresh states absorb refresh but not an
MR4 read, so a due MR4 read wakes the device from every parked state. An
oscillator run that falls due wakes the device from PD, and no PDE issues
from its OSCSTART to the MRR of MR36.

An update that meets a parked device waits for it. The controller issues the
exit commands of the state (PDX from PD, SRX from SR, PDX and SRX from SRPD,
DSX and SRX from DS), waits for their exit times (tXP, tXSR, 16 x tXDSM) and
only then stops issuing for the update, so ``dfi_phyupd_ack`` or
``dfi_ctrlupd_req`` rises with the device in ACTIVE. No PDE, SRE or DSE
issues from the cycle after ``dfi_phyupd_req`` rises or a controller update
falls due until the window has closed.

Once the idle timer of self-refresh has run out, the walk into self-refresh
goes on through the PDX and PREA that lead there, also when SR_EN is cleared
meanwhile. On that walk, only an urgent refresh (see Refresh), a due MR4 read,
new traffic, an update and a switch bring the device back. A refresh that is
due but not urgent is paid before SRE, and an oscillator run waits for the
next wake, because the device refreshes itself in self-refresh. No PDE or SRE
issues in the cycle in which a wake appears. SRE issues only at a refresh
debt of zero or less, counting a tick in its own cycle. On the walk, the
power manager therefore leaves the scheduler free in ACTIVE until the refresh
manager has brought the debt down to zero. The wake hold keeps the
device parked until the oldest queued request of the channel is WAKE_AGE
cycles old or WAKE_COUNT requests are queued. A request of a LAT_CRIT port
wakes the device at once.

A request admitted to a parked channel gets its first DRAM command within
this many cycles of its admission, when it is the oldest request of the
channel::

   T_WAKE = WAKE_AGE + T_LP + T_EXIT + T_OWED + 6

* WAKE_AGE is 0 for a request of a LAT_CRIT port. The hold also ends
  earlier once WAKE_COUNT requests are queued.
* T_LP is the time the PHY takes to drop ``dfi_lp_ack`` after
  ``dfi_lp_req`` falls. It is at most HS_TIMEOUT cycles, and 0 when
  HS_TIMEOUT is 0, because the exit then goes on without the answer.
* T_EXIT is the exit time of the deepest state that the channel has entered
  or is entering, in CK of the active rate converted to cycles (2, 1 or 1/2
  CK per cycle), rounded up, plus one cycle per exit command. It counts the
  minimum time in a state just entered. For PD it is tCKE + tXP, for SR
  tSR + tXSR, for SRPD tCKE + tXP + tXSR and for DS 16 x tXDSM + tXSR. A
  channel enters a state only after the idle timers of that state and of
  every state before it have run out, so the deepest enabled state bounds
  every request.
* T_OWED is 0 unless something is owed at the exit. A refresh that is
  urgent at the exit, or that is running when the request arrives, adds the
  Refresh section's bound W on the time from a refresh becoming urgent to its
  command, plus tRFCab (tRFCpb for a REFPB). A due MR4 or oscillator read adds
  tMRR.
* The 6 cycles are two for the release of the hold and the drop of
  ``dfi_lp_req``, and four for the restart of the scheduler after the exit
  command, which overlap the exit time when that is longer.

A younger request follows the older requests of the channel by the
scheduling rules. The bound leaves out an open PHY-update or
controller-update window, which holds every command until it closes. A
switch requested meanwhile takes the power state over, and the Frequency
switch section applies, with its ZQ latch and tZQLAT after the self-refresh
exit.

The power manager issues the entry and exit commands itself, so the scheduler
clock can stay off while the channel is parked. With CG_EN set, the scheduler
clock is enabled only while the active copy holds work or a command is due
(a refresh, MR4 read, RFM or oscillator command),
and the shadow copy's clock only while a switch is armed. A refresh request
that waits for its timing does not keep the scheduler clock on. This holds for
a REFPB, REFAB or RFMPB and for the PRE or PREA before it, while the timing
allows it on no phase of the cycle (for example within tpbR2pbR or tRFCpb of
the refresh before). The clock comes back on in the cycle in which the timing
allows the command, which then issues as it would with the clock on. A request
that reaches the empty queue while the clock is off waits, as at an idle
channel, for stage 1 to refill before its first pick. While the channel is
parked the scheduler clock stays off, and once the device is back in ACTIVE,
stage 1 needs two cycles to refill before the first pick. The first command
after an exit command therefore issues no earlier than the fourth cycle after
it, one cycle later than with CG_EN clear where the exit time (tXP after a PDX)
ends sooner, and the waiting requests can then issue in another order. T_WAKE
holds with CG_EN set or clear.

PHY maintenance
~~~~~~~~~~~~~~~

With PHY_OSC_INTERVAL non-zero, the controller issues OSCSTART every
PHY_OSC_INTERVAL cycles, waits PHY_OSC_RUNTIME cycles and reads MR35 and MR36
by MRR. No PDE issues from the OSCSTART to the MRR of MR36, so a run never
spans a power-down. The first count after initialization is the baseline. A
later count that differs from the baseline by more than PHY_OSC_THRESH raises
``dfi_retrain_req`` and sets STATUS.DRIFT and INT_STATUS.DRIFT. The first count
after a retraining becomes the new baseline.

The interval runs from one OSCSTART to the next, so the run and the reads do
not lengthen it. The next OSCSTART is requested PHY_OSC_INTERVAL cycles after
the cycle in which the previous one issued. Only one run is in flight at a
time. If the PHY has not yet returned the MR36 byte by then, which happens
when PHY_OSC_INTERVAL is shorter than the run and its reads, the OSCSTART is
requested 5 cycles after the cycle of ``dfi_rddata_valid`` that carries that
byte, and the next interval runs from this later OSCSTART. The first OSCSTART
after initialization is requested PHY_OSC_INTERVAL cycles after INIT_DONE is
set. An OSCSTART issues in the first cycle that the timing parameters allow.

The MRR of MR35 is requested PHY_OSC_RUNTIME + 1 cycles after OSCSTART (2 at
the least), so that the run lasts PHY_OSC_RUNTIME cycles at the device also
when OSCSTART takes phase 1 and the MRR phase 0. The MRR of MR36 follows it. An MRR needs a cycle without a column command and a
free read slot on the data bus, which steady column traffic would never leave.
Once an oscillator MRR has waited 8 cycles, the scheduler therefore issues no
new RD, WR or CASWS until the MRR of MR36 has issued. The MR4 read of the
refresh manager gets the same hold. Row commands go on
meanwhile. Both MRRs then issue within this many cycles of OSCSTART::

   T_OSC = PHY_OSC_RUNTIME + 12 + C(max(tWTR_L, tCCD_L, 6)) + C(tMRR)

* C(n) is n CK of the active rate in cycles: n/2 rounded up at 6400 MT/s, n
  at 3200 MT/s and 2n at 1600 MT/s.
* The longest of tWTR_L, tCCD_L and 6 CK (the span of a BL32 burst on the
  data bus) is the wait after the last column command before the hold.
* The 12 cycles are the cycle after the run, the 8 cycles of wait, the
  registered readiness and the alternate command cycles at 1600 MT/s.

With the README's timing sets and PHY_OSC_RUNTIME of 256, T_OSC is 288 cycles
at 6400 MT/s, 294 at 3200 MT/s and 310 at 1600 MT/s.

An oscillator command takes the slot of a refresh request that cannot issue
in that cycle, and a refresh command that can issue goes first. The bounds on
OSCSTART and T_OSC leave out an open PHY-update or controller-update window,
which holds every command until it closes. They also leave out the refresh,
MR4 and sequencer commands that issue meanwhile, each with its own spacing to
the next command (tRFCab after REFAB, tMRR after an MR4 read).

A frequency switch holds back the maintenance that the controller starts on
its own. From the cycle after a switch sets STATUS.SWITCH_BUSY, the channel
requests no oscillator command and begins no controller update until the
first of these:

* the channel's queue issues its first ACT, RD, WR or PRE after the swap,
* a cycle after the swap finds the channel's active copy empty,
* 64 cycles have passed since the swap.

The last bound ends the hold also when the waiting requests cannot issue, for
example those of a port at rate 0 with HARD_LIMIT set. A run or an update that
falls due meanwhile waits for the end of this hold, however long the drain and
the switch take, and is requested then. With no queue command and a non-empty
active copy after the swap, an oscillator run that fell due is requested in
the 65th cycle after the swap. A run already started
reads MR35 and MR36 after the hold, so its reads fall outside T_OSC. Only one
run and one update wait, whatever number of intervals the hold spans, and the
cadence restarts from them: the next OSCSTART is requested PHY_OSC_INTERVAL
cycles after the deferred one issued, and the next controller update falls
due PHY_CTRLUPD + 2 cycles after the deferred one began. A PHY-requested update
is not held.

No PHY-update window is granted and no controller update begins while an MR4
read of the refresh manager is in flight, from the cycle in which its MRR
issues to the cycle in which its code applies. ``dfi_phyupd_ack`` and
``dfi_ctrlupd_req`` do not rise in that span, and the window waits in its
drain with the scheduler held, which stops further MRRs. The refresh rate
therefore never changes inside an update window.

An oscillator run whose OSCSTART has been requested completes, with its reads,
after PHY_OSC_INTERVAL is written to 0, and a controller update that has begun
completes after PHY_CTRLUPD is written to 0.

Frequency switch
~~~~~~~~~~~~~~~~

You request a switch with SWITCH.TARGET and SWITCH.REQ, or the governor does.
A request to the active rate completes at once. It sets INT_STATUS.SWITCH_DONE
and counts in CNT_SWITCHES with a blackout of zero. A request made while a
switch runs is held in STATUS.PENDING, and the latest target is taken when the
current switch ends. The governor drops its own decision rather than have it
held, so only a software request waits in STATUS.PENDING behind a running
switch. `Rate governor`_ gives the outcome when a software request and a
governor request meet.

The sequencer runs on both channels in lockstep and owns the power state of
both channels from the start of the preparation to the swap.

1. Prepare. Both channels are brought to the active state, paying every exit
   time. The target timing set is loaded into the free slot of each timing
   engine. MR16 selects the set point that is not in operation as FSP-WR, and
   the target profile's mode registers are written to it between traffic.
   Refresh is pulled in until the debt of each channel is at or below the
   floor of the preparation, and an urgent refresh goes first. The floor is
   the lower of zero and two below the self-refresh threshold of step 4 with
   PER_BANK clear, and the lower of minus 3 and two below that threshold with
   PER_BANK set, so that a REFAB, which pays a whole round, leaves the drain
   about 16 intervals clear of the threshold. The sequencer pays the debt with
   a PREA, when a bank is open, and then REFAB commands. Below zero it pulls
   in only while the debt stays at or above minus CREDIT with PER_BANK clear,
   and with PER_BANK set, where a REFAB pays a whole round, only from a debt
   of minus 2 or more. Once its PREA or REFAB has waited 8 cycles on a
   channel, the scheduler issues no new column command or ACT there until
   that REFAB has issued, so the debt is paid between the queued requests and
   not after the last of them. An urgent refresh ends the hold, and once
   urgent refreshes have ended it three times, no hold is taken on that
   channel before that REFAB. The
   preparation ends once the last refresh issued on each channel, by the
   sequencer or by the refresh manager, is over, tRFCab of the active timing
   set after a REFAB and tRFCpb after a REFPB.
2. Arm. Admission moves to the shadow copies.
3. Drain. The active copies issue until they are empty. Each bank is closed by
   auto-precharge on its last queued access, or precharged as soon as no queued
   work remains for it. A refresh that becomes mandatory is issued first. A
   refresh that is not mandatory starts only while the channel's active copy
   still holds requests, never after it has emptied. While requests remain, the
   sequencer pulls refresh in as in the preparation, within the same bounds,
   whenever the debt is zero or below but above the floor of the preparation,
   so that no refresh turns urgent between the last data and self-refresh
   entry. With PER_BANK set and a debt below minus 2, where a REFAB would take
   the debt below minus 18, it pulls in with REFPB instead, to the bank that
   the refresh manager would refresh next, as long as the debt stays at or
   above minus CREDIT. A PREA goes first when a bank is open, and the hold of
   the preparation applies to these REFPB commands as to a REFAB. The pull-in
   waits while the refresh manager has a refresh or an MR4 read waiting, so
   that an MR4 read is not held behind a PREA of the pull-in. It does not wait
   for an RFM, which it goes ahead of at the command slot.
4. Self-refresh entry on both channels, once the banks are closed, the last
   data transfer is over and the debt of each channel is at most the
   self-refresh threshold, DEBT_LIMIT minus the room. The room is the number of
   refresh intervals that fit in tXSR plus tZQLAT of the new profile plus 16
   cycles, rounded up, at least one and at most 15, at REF_INTERVAL with MR4_EN
   clear and at REF_INTERVAL / 4, the shortest interval that MR4 reads can
   give, with MR4_EN set. It counts the intervals that can end from
   self-refresh exit to the first refresh after the swap, and the 16 cycles
   cover the command slots of the exit and the restart of refresh after the
   swap. No interval adds to the debt before the timing engine's tXSR after the
   exit has passed (see Refresh), but the room still counts tXSR of the new
   profile, because in cycles it can be longer than the old set's tXSR that the
   engine counts, so the room is an upper bound. The threshold is below zero
   where DEBT_LIMIT is smaller than the room. A channel whose debt is above it
   gets refresh commands until its debt is at most the threshold, counting the
   intervals that end meanwhile. They are REFAB commands, and one is enough
   with PER_BANK set because it pays a whole round. With PER_BANK set and a
   debt below minus 2 they are REFPB commands to the refresh manager's next
   bank, one for each interval by which the debt lies above the threshold. They
   take no account of CREDIT. After these REFPB commands have brought the
   debt to the threshold, each interval but the first that takes it back
   above moves their target one further below the threshold, so that the
   intervals that end while SRE waits for tRFCpb are paid ahead. A PREA is issued only for a bank that is left
   open. Banks that close by auto-precharge need none, so SRE goes on the first
   cycle the timing parameters allow (tRPpb after the last auto-precharge and
   tCMDPD after the last command).
5. MRW of MR16 with FSP-OP set to the target set point.
6. Frequency-change handshake with ``dfi_frequency`` at the target rate,
   started in the cycle after the MRW so that tFC runs during the relock.
   The handshake never starts while the PHY interface of a channel still
   has write data to send or read or MRR data to receive. Read data can
   come back up to 16 cycles after its enable, after the device bus is
   already quiet, so ``dfi_init_start`` can rise some cycles after the MRW.
   ``dfi_init_start`` falls in the cycle after ``dfi_init_complete`` rises.
7. SRX in the first command slot in which the handshake is complete and tFC
   has passed since the MRW, then tXSR. For tFC and tXSR the sequencer waits
   for the longer of the old and the new profile's value in cycles, each at
   its own rate, because the timing engine still counts the old timing set.
8. ZQLATCH and tZQLAT of the new profile. The device keeps calibrating in the
   background after the ZQSTART of initialization, so a switch latches without
   a new start.
9. Swap, in the fourth cycle before the first one that tZQLAT allows. The
   shadow copy becomes the active copy, the new timing set becomes active and
   STATUS.RATE changes. INT_STATUS.SWITCH_DONE is set, CNT_SWITCHES counts up
   and CNT_BLACKOUT_MAX is updated. The timing engine allows no pick in the
   cycle of the swap and the two after it, while its readiness moves to the
   new rate, and stage 1 of the scheduler refills from the new active copy in
   the same cycles. The first pick at the new rate comes three cycles after
   the swap, so it reaches the issue register four cycles after the swap, as
   tZQLAT ends.

   The sequencer paces its steps from the timing readiness of its next
   command, which is for the cycle of issue, and from its own cycle counts,
   which start at the pick of the command they follow. It never waits to see
   its command leave the issue register. At 1600 MT/s it picks the SRX and
   the ZQLATCH in the cycle before a cycle with a CK edge, and the swap keeps
   the new rate's CK edges on the cycles of those commands.

   The SRX and the ZQLATCH issue after the PHY has relocked, so they take
   phase 0 at every target rate. The timing engine counts their parameters
   with the old timing set and rate until the swap. At 6400 MT/s it can
   allow phase 1 of a cycle first, and the command then goes on phase 0 of
   the next command slot, the first one that every parameter allows.

The debt never exceeds DEBT_LIMIT across a switch, at every setting that keeps
the rules of `Refresh`_. The sequencer reads the exact signed debt of each
channel from the refresh manager, including the part below zero that STATUS
does not show. It therefore sees every interval end, with MR4_EN set as well,
and pulls refresh in exactly as far as the rules of step 1 allow, over a drain
of any length.

Refresh writes apply to a running switch at once. While REF_CTRL.ENABLE is
clear the sequencer issues no REFAB or REFPB and its floors count as met, so a
switch whose preparation or drain sees ENABLE cleared goes on as one that
started with ENABLE clear. The floors and the room follow every write of
DEBT_LIMIT, PER_BANK, MR4_EN and REF_INTERVAL. The preparation and the drain
issue no command in the cycle of a write that changes one of them. After a
write that changes the interval of the room (REF_INTERVAL, or REF_INTERVAL / 4
with MR4_EN set) they issue none until the room has been counted again, which
takes at most 16 cycles. A write that changes PER_BANK or REF_INTERVAL
restarts the debt at zero (see `Refresh`_), and the switch then pays against
the new floors and completes.

A refresh stays out of the blackout as long as the sequencer can pull the
debt down to two below the threshold before arming and between the drain's
requests. Where it cannot, the refresh of step 4 follows the last data and
falls inside the blackout. With PER_BANK clear the programming rules of
`Refresh`_ exclude this. With PER_BANK set it happens where two below the
threshold lies below minus CREDIT, where the debt lies above the threshold but
below minus 2 when a switch arms with its active copies empty, because the
preparation pays only with REFAB, and where an interval ends after the last
pull-in. The REFAB of step 4 issues only from a debt of minus 2 or more, so it
leaves the debt at minus 18 or above, and the REFPB commands of step 4 stop at
the threshold, which is at least minus 15, or at their lowered target below
it.

No oscillator run or read and no controller update issues from the start of
a switch to the first queue command at the new rate (see `PHY maintenance`_),
so neither falls inside the blackout or delays that command.

The AXI ports keep accepting throughout, unless the shadow copy is full for a
port. A write still in the active copy and a read of the same line in the
shadow copy are ordered by the swap, because the shadow copy issues only after
the active copy has emptied.

The blackout runs from the later of the end of the last data transfer at the
old rate and the end of any refresh that was mandatory at arming, to the swap.
Both channels switch together, so the last data transfer is the last one on
the device data bus of either channel. When the active copies are empty at
arming it starts at arming. CNT_BLACKOUT_MAX counts the cycles from the end of
that transfer or refresh up to and including the swap. At 1600 MT/s a
transfer ends with the second cycle of its last CK.

Arming is the first cycle in which admission goes to the shadow copies. A
refresh is mandatory at arming on a channel whose debt in that cycle is at
least the urgent threshold of the table in `Refresh`_. That refresh is the
first REFAB or REFPB issued on the channel from the cycle of arming on, and it
ends with the last CK of tRFCab after a REFAB, or of tRFCpb after a REFPB, of
the old timing set, counted from the CK of the command. At 6400 MT/s a
refresh on phase 1 with an even tRFC therefore ends one cycle later than one
on phase 0. If the refresh manager drops the refresh without a command,
after a write that changes PER_BANK or REF_INTERVAL or clears ENABLE, the
blackout starts from the data alone.

A testbench that sees only the DFI can measure the blackout from the last
``dfi_rddata_en`` or ``dfi_wrdata_en`` on either channel to the first queue
command after the ZQLATCH. That figure is longer than the counter by the
difference RL minus PHYRDEN (WL minus PHYWRDATA for a write) of the old rate,
in cycles and one more at 1600 MT/s, plus the cycles from the first cycle
after the swap to the first queue command, which are at least four. It is
held to the same budget. The relock time of the budget is that of the channel
whose PHY relocks last, because the handshake ends only when every channel has
relocked. The blackout must stay within 64 cycles plus tXSR (in cycles, the
longer of the old and the new profile's, as in step 7) plus the PHY's relock
time (from the rise of ``dfi_init_start`` to the rise of
``dfi_init_complete``). Because the mode registers are written and the refresh
debt is paid during the preparation,
neither falls inside the blackout.

SRX waits for the handshake and for tFC, so a PHY that relocks faster than
tFC cannot shorten the blackout below what tFC allows. For a relock time R,
the counter is at most H + max(R, tFC) + tXSR + tZQLAT, with tFC and tXSR as
in step 7 and tZQLAT of the new profile, all in cycles, and H the number of
cycles from the start of the blackout to the rise of ``dfi_init_start``. H is
the wait for SRE
under the old timing set (step 4), one cycle to the FSP-OP MRW (two at
1600 MT/s) and two cycles to the handshake, which also waits for read data
still in the PHY. A PHY-update window anywhere from the start of the blackout
to the swap adds its length, and a refresh that is still running at the last
data holds SRE for the rest of its tRFCab or tRFCpb. With the README's timing
sets and
no refresh running at the last data, H is at most 40 cycles (a write last at
1600 MT/s) and tZQLAT is 12 cycles, so the blackout stays within
64 + tXSR + max(R, tFC) cycles on the DFI as well. Where R is at least tFC
this is the budget above. A PHY that relocks faster than tFC exceeds the
budget by up to tFC minus R.

An RFMPB holds SRE until tRFMpb of its bank has passed, and H does not count
it, so no RFMPB issued before the start of the blackout may still run at that
start. The budget leaves at most 49 cycles for the wait for SRE from 6400 and
3200 MT/s (48 from 1600 MT/s), against a tRFMpb of 56 cycles in the README's
timing sets, so an RFMPB issued fewer than 7 cycles before the end of the last
data transfer (8 from 1600 MT/s) would miss the budget. Without the rule
below, the refresh manager could issue the RFMPB of a bank whose last request
had completed while requests to other banks still waited, up to the cycle in
which the active copy emptied, and a write at 6400 MT/s ends its data about 6
cycles after its WR. The refresh manager therefore sends an RFMPB, from the
start of the preparation to the swap, only to a bank that still has a request
in the active copy (see `Refresh`_). The bank is closed for the RFMPB, so that
request needs an ACT, which waits for tRFMpb, and the RFMPB has ended before
the request's data and thus before the blackout. An RFMPB issued before the
preparation started has ended before arming as long as tRFMpb is at most 59
cycles, the shortest preparation (one cycle to wake, 36 to load the timing
set, two to count the room, the MRW of MR16, 17 to walk the mode-register
list, one to pay and one to arm).

Refresh commands of step 4 fall inside the blackout only where the settings
break the switch rules of `Refresh`_, and there they add their time to H. A
testbench finds them on the DFI as the REFAB and REFPB commands of a channel
from the start of the blackout to its SRE, and the wait for SRE of that
channel grows by the spacing that follows each of them, with ceil(t) as in
`Refresh`_ and every parameter of the old timing set:

* ceil(tRFCab) after a REFAB,
* ceil(tpbR2pbR) from a REFPB to the next REFPB, or up to ceil(tRFCpb) where
  the next one pays an interval that ended while SRE waited for tRFCpb,
* ceil(tRFCpb) from a REFPB to a REFAB or to SRE.

H then takes the larger of the two channels' waits. The PREA of a bank that is
still open and its tRPab are in H already, because SRE needs them too. Let K
be the number of intervals that end on the channel from the start of the
blackout to its SRE. The debt never exceeds DEBT_LIMIT, so with PER_BANK clear
step 4 issues at most room + K REFAB. With PER_BANK set it issues at most one
REFAB, because a REFAB lowers the debt by 16 and the room is at most 15, and
at most max(0, room - DEBT_LIMIT - 3) + K + E REFPB, because it issues REFPB
only at a debt of minus 3 or below and ends at most E below the threshold. E
is the number of intervals, but the first, that take the debt back above the
threshold after the REFPB commands of step 4 have brought it there, each of
which lowers their target by one. K is at most one more than the wait for
SRE divided by P, and E is below K. The count is finite, because with PER_BANK clear the
rule W_AB < P of `Refresh`_ keeps ceil(tRFCab) below P, and with PER_BANK
set a debt that climbs back to minus 2 gets the REFAB. Where the REFPB
commands keep ahead of the intervals, a lowered target leaves room for the
intervals that end while SRE waits for tRFCpb, so E stops growing once it
reaches the number of intervals that can end in that wait, also where P is
shorter than tRFCpb.

Once a channel's active copy has emptied, the sequencer presents its PREA,
REFAB, REFPB or SRE to that channel only in a cycle in which the timing
parameters allow the command. It therefore never holds the command slot
against a request of the refresh manager that is ready, such as an MR4 read,
and each of these commands still issues in the first cycle that its timing
allows, because the sequencer's request goes first when both are ready. The
pull-in between the drain's requests keeps its request up while it waits,
because its hold counts those cycles. The mode-register writes of the
preparation (MR16 and the target profile's list) are presented in the same
way on every channel, whether or not its active copy is empty, only in a cycle
in which tMRW and tMRD allow them, and the next write waits until each channel
has issued the current one.

Rate governor
~~~~~~~~~~~~~

With GOV_CTRL.ENABLE set, the governor counts the busy data slots of all
channels over windows of GOV_WINDOW cycles. A window is quiet when its busy
slots are fewer than LOW / 256 of the slots the active rate offers in it
(two per cycle and channel at 6400 MT/s, one at 3200 MT/s, one every other
cycle at 1600 MT/s). After QUIET_WINDOWS quiet windows in a row it requests
one step down (6400 to 3200, 3200 to 1600), never past FLOOR. When a window's
busy slots pass HIGH / 256 of that number, or the fullest active copy holds
more than QUEUE_HIGH entries on average over the window, it requests one step
up, never past CEILING. It requests nothing before INIT_DONE.

The governor also requests nothing while a switch is requested or runs. For
this rule a software switch counts from the ``clk`` cycle in which the register
file takes a SWITCH write with REQ set. That is the cycle in which the write
leaves the APB bridge's clock crossing, two to four ``clk`` cycles after the
``pclk`` edge that samples PENABLE high, depending on the phase of the two
clocks. It counts even when TARGET is 3 or names the active rate. It counts
in that cycle and the next, while the register file passes the request to the
sequencer, and then for as long as STATUS.PENDING or STATUS.SWITCH_BUSY is
set. SWITCH_BUSY falls in the cycle in which STATUS.RATE shows the new rate.
The governor's own switch counts from its request to its swap in the same way.

A decision that the governor takes at the end of a window is dropped, not
held, when a switch is requested or runs in the cycle in which the governor
would request. After the last such cycle the governor starts new windows with
a quiet-window count of zero, so its next decision rests on whole windows at
the new rate.

A software request and a governor request therefore resolve as follows. In
either case the software target is the last one taken.

.. list-table::
   :header-rows: 1

   * - Order
     - Outcome
   * - The register file takes the SWITCH write before the governor's request,
       or in the same cycle
     - The governor's decision is dropped. One switch runs, to the software
       target.
   * - The governor's request comes at least one cycle before the register
       file takes the SWITCH write
     - The governor's switch runs first. The software request is held in
       STATUS.PENDING and runs after the governor's swap, so two switches run.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
     - Counts
   * - 0x2000 + 0x20 x port, +0x00 and +0x04
     - CNT_RD_BYTES_LO, _HI
     - 32 bytes per R beat handshake
   * - +0x08, +0x0C
     - CNT_WR_BYTES_LO, _HI
     - 32 bytes per W beat handshake
   * - +0x10, +0x14
     - CNT_LAT_SUM_LO, _HI
     - Sum of read latencies, cycles from AR acceptance to the last R beat
   * - +0x18
     - CNT_LAT_COUNT
     - Read bursts completed
   * - +0x1C
     - CNT_LAT_MAX
     - Longest read latency
   * - 0x2200 + 0x20 x channel, +0x00 to +0x10
     - CNT_RES_ACTIVE, _PD, _SR, _SRPD, _DS
     - Cycles the DRAM of the channel spent in each power state from
       INIT_DONE, saturating. The self-refresh of a switch counts as SR.
   * - 0x2300
     - CNT_SWITCHES
     - Completed frequency switches
   * - 0x2304
     - CNT_BLACKOUT_MAX
     - Longest switch blackout in cycles
   * - 0x2308
     - CNT_CTRL
     - W1P bit 0 CLEAR clears every counter

Reading a LO register latches the matching HI register, so a LO read followed
by a HI read gives a consistent 64-bit value.

Every counter saturates and never wraps. The byte counters stop at all ones
(2^64 - 32 bytes), CNT_LAT_COUNT at 2^32 - 1, and CNT_LAT_SUM stops in the
same cycle as CNT_LAT_COUNT, so their quotient stays the mean latency of the
counted bursts. A latency longer than 65,535 cycles is counted as 65,535 in
CNT_LAT_SUM and CNT_LAT_MAX. The residency counters and CNT_SWITCHES stop at
2^32 - 1. CNT_CTRL.CLEAR sets every counter to zero, and a count that falls
in the cycle of the clear is lost.

Ordering
--------

This section gives the outcome wherever requests can meet on one address or
resource, or states that the order is free. A write "before" a read means that
its B response came before the read's AR was accepted. Writes that overlap a
read in time are concurrent with it.

.. list-table::
   :header-rows: 1

   * - Situation
     - Outcome
   * - Reads and writes of one line from two ports, concurrent
     - The order between them is free. Each read returns, byte by byte, the
       data of a write to that byte, unless another write to the byte was
       ordered after it (its AW came after that write's B, or it followed it
       with the same port and ID) and completed before the read's AR. It
       returns the earlier data only when no write to the byte completed
       before the AR.
   * - A read after a write's B (any port)
     - The read sees that write or a later one, never older data.
   * - A read and a write of one line admitted to a queue in the same cycle
     - The write is ordered first, so the read returns the written bytes.
   * - Two writes of one line from one port
     - They take effect in AW order, because a port admits its lines in
       order.
   * - Requests with one ID on one port
     - B responses in AW order and R bursts in AR order, as AXI requires.
       Reads and writes are not ordered with respect to each other.
   * - Requests with different IDs
     - Responses can come in any order. The beats of one R burst are never
       interleaved with those of another.
   * - Error bursts within an ID
     - They keep their place in the order of the ID, for B and for R.
   * - Requests across a frequency switch
     - None is lost or duplicated. Requests in the active copy issue before
       those admitted to the shadow copy, so order on one line is kept.
   * - A burst that needs more reorder space than is free
     - The AR waits in the port's AR slice until the whole burst fits, and
       AR ready falls once that slice is full. Other ports are not affected.
   * - A port at its cap in the admission copy
     - That port waits. Other ports keep being admitted.
   * - MRR and traffic
     - An MRR issues alone in its cycle and its data never reaches a port.
   * - A configuration write and traffic
     - The write applies to commands picked after it. Address map writes are
       refused unless the block is quiescent. A profile applies only at the
       next initialization or switch to it.
   * - Two switch requests
     - The later target replaces a held one. A software request wins over a
       governor request of the same cycle.
   * - A counter read and its update
     - Reading LO latches HI. A CLEAR and an update of the same cycle leave
       the counter cleared.

Inside a queue copy, each request is linked to the youngest older request to
the same line, in the read or the write queue, and is not eligible until that
request has issued. Issue order on a bank is execution order in the DRAM, so
issue is enough. The rules below keep the links sound:

* A link names the slot and its generation. It is satisfied once that slot is
  empty or its generation has changed, and it is then cleared for good, so a
  reused slot is never mistaken for the old entry.
* A request admitted in the cycle that its predecessor issues is still linked
  to it, and the link is satisfied as soon as the predecessor has left.
* A slot freed by an issue can be allocated again from the next cycle on.
* A write's data row stays reserved until the PHY interface has read it, while
  its link is released at issue.
* Read data is never forwarded from queued write data.
* The page-hit and bank-state tags of a request admitted in a cycle include
  that cycle's commands.
* A stage-1 candidate is one cycle old, so the global pick skips any entry,
  and any bank, that issued in the previous cycle.

Errors and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Address above capacity
     - DECERR, no DRAM access, W beats consumed, zero read data
   * - Burst crossing 4 KB, WRAP length not 2, 4, 8 or 16, beat size above
       32 bytes
     - SLVERR, no DRAM access, W beats consumed, zero read data
   * - Exclusive access
     - OKAY, done as a normal access
   * - APB access to an unmapped address, write to a RO register, ``pstrb``
       other than 4'hF
     - PSLVERR, no effect
   * - APB access while the ``clk`` domain is in reset
     - PSLVERR, no effect
   * - MR4 reports a temperature out of range
     - STATUS.MR4_ALARM and INT_STATUS.MR4, refresh rate follows MR4
   * - Oscillator drift past PHY_OSC_THRESH
     - Retraining request to the PHY, STATUS.DRIFT and INT_STATUS.DRIFT
   * - PHY handshake unanswered for HS_TIMEOUT cycles
     - STATUS.HS_TIMEOUT and INT_STATUS.HS_TIMEOUT, the handshake is held
       (the low-power handshake goes on without its answer)

A ``clk`` reset alone clears every unit, drops every outstanding AXI
transaction without a response, returns the registers and counters to their
reset values and drives ``dfi_reset_n`` low with every DFI command NOP and
every enable low. AW, AR and W ready are low while ``rst_n`` is asserted and
stay low after it until you have programmed the block again and a new
initialization has finished, as the section Flow control gives. During the reset and until the
bridge sees the ``clk`` domain running again, every APB transfer gets
PSLVERR.

A ``pclk`` reset alone clears the APB bridge only. A transfer in flight is
abandoned. Its register effect either happens whole or not at all, and no
later transfer completes with its answer. DRAM traffic, registers and
counters are undisturbed, and the first transfer after ``presetn`` is released
completes normally.

Protocol models
---------------

The ordering protocol and the pick pipeline are model-checked in Murphi, with
two models in ``model/``. ``make model`` runs them through ``model/run.sh``,
outside CI. Each run generates a verifier with rumur, compiles it with
``cc -O2 -mcx16`` and checks it with a five-minute limit. The script fails on
any error, on a time-out and on a planted fault that is not caught.

The message model (``ordering.m``) holds two ports with two IDs each, two
lines, one channel with two queue copies of two read and two write entries,
per-port caps of one entry per queue and copy, two reorder slots per port and
three bursts of one line each. It covers AXI order per ID including error
bursts, same-line links across the read and write queues, B after admission,
admission into the active or shadow copy, the drain and swap, the hard-limit
exceptions, the write data rows, DRAM execution (in issue order for one line)
and the return through the reorder buffer. A message that a state does not
expect is an error. It checks the data of every read against the write order
the masters observed, AXI order of every response, that each request is held
exactly once until it completes, and that the system can always finish.

The cycle model (``pick.m``) holds one channel with two copies of two read and
two write slots, two lines in two banks and one row each, stage-1 candidates
registered per bank and direction, the global pick with phase placement at
6400 MT/s, the issue register, auto-precharge, slot generations, the link
clear, the page tags, read and write batching, one maintenance command and one
switch, for four requests. Every choice of the global pick among ready
candidates is explored. A command picked in one cycle sits in the issue
register in the next, and only then do the consumers act on it: the DFI
phases, the bank state and the tags, the retirement of its entry and the
links behind it. The pick skips the entry and the bank of the commands in the
issue register and of those issued the cycle before. The model checks that a
picked candidate still names its queued entry and was not picked before, that
the held command still names that entry in the active copy when it executes,
that entries of one line issue in admission order with the write first in a
same-cycle pair, that every read executes after exactly the writes admitted
ahead of it (a version per line), that a column command never finds its bank
closed nor an ACT its bank open, that no two commands share a DFI phase, that
tags match the bank state, and that the queues can always drain.

Both models report a state from which the system cannot move on as a deadlock.
Each run must also reach a list of situations (cover properties), such as
requests in both copies, a read linked behind a write, a data row held after
its write issued and a held entry with a request linked behind it, so a run
that never gets there fails.
The message model is run in two parts to stay within the limit. One part has
error bursts and no switch. The other has the switch and a port held at rate 0,
with one ID per port and no error bursts.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Result
   * - ordering_ids
     - 506,927
     - 29 s
     - No error, every cover reached
   * - ordering_switch
     - 674,559
     - 48 s
     - No error, every cover reached
   * - pick
     - 326,498
     - 153 s
     - No error, every cover reached

The times were measured with ``make model`` held to two cores of a shared
build machine and are for orientation only. Every planted fault below was
caught within 30 s.

Each planted fault below is a configuration of a model that must fail, and
each names the directed test that carries its case in the testbench.

.. list-table::
   :header-rows: 1

   * - Fault
     - Failure found
     - Rule it confirms, and its test
   * - Write data row freed at issue (``row_freed_at_issue``)
     - A write is executed with the data of a later write that took its slot
     - Data row held until the PHY interface reads it. Command queue test
       ``case4_data_row_held``, channel case ``write_row_reuse``
   * - No hard-limit exceptions (``no_limit_exception``)
     - Deadlock, the switch never drains past a held entry
     - Hard limit ignored during the drain and behind a link. Command queue tests
       ``case2_limit_drain`` and ``case2_limit_follower``, top-level case
       ``switch_drain_hard_limit``
   * - Error responses not held in ID order (``error_out_of_order``)
     - An error read overtakes an older read of its ID
     - Error bursts keep their place. Port test (errors on one ID), top-level
       test ``errors``
   * - No links across the read and write queues (``no_cross_queue_link``)
     - A read after a write's B returns the old data
     - Links across queues. Top-level case ``read_after_b_same_line``: a write
       of a line, its B, then a read of the line from another port while
       reads of other lines keep the read queue busy
   * - Link kept after it is satisfied (``link_not_cleared``)
     - After its predecessor issued, a request's link matches a new entry of
       its own line that took the slot with the same generation, so the two
       wait on each other
     - Link cleared for good. Command queue test ``case1_generation_wrap``, channel
       case ``generation_wrap``
   * - Admission tag from the registered bank state
       (``stale_admission_tag``)
     - A request admitted in the cycle of an ACT or auto-precharge carries a
       wrong page tag
     - Tags include the same cycle's commands. Command queue test
       ``dr3_admit_at_act``
   * - Batches end only at watermarks and lengths
       (``batch_watermarks_only``)
     - Deadlock, a write batch waits on writes linked behind reads
     - Batch ends when nothing can issue. Command queue test ``dr1_linked_writes``
   * - No staleness rule for the cycle after an issue
       (``no_staleness_rule``)
     - A candidate whose command left the issue register in the previous
       cycle is picked again after its slot was freed
     - Skip the entry and bank issued the cycle before. Command queue test
       ``staleness``
   * - Issue register left out of the staleness rule
       (``held_not_excluded``)
     - The entry of the column command held in the issue register is picked
       a second time (duplicate issue)
     - Skip the entry and bank held in the issue register. Command queue test
       ``staleness``, whose back-to-back column readiness offers the held
       entry again
   * - Read linked ahead of a write of the same cycle
       (``read_linked_first``)
     - Entries of one line issue against their admission order
     - Write first. Command queue test ``same_line_order``

With the design's rules no model found an error. Writing the models settled
these points, which the sections above state: a slot freed by an issue is
allocated again from the next cycle on, the DRAM executes the commands of one
line in issue order, the hard-limit exception for a linked request applies
whatever the port of the request behind it, and the same-cycle write-first
rule is a choice, because the message model shows that either order is
allowed for requests that are concurrent at the ports.

With the issue register the model settled these further points. An entry
stays queued, eligible and counted in its copy until the cycle its command
leaves the issue register, so the swap waits for the held command, a request
admitted in the cycle of the pick or of the issue links to the entry's slot
and generation, and the watermarks still count a held entry for that one
cycle. The batch counts a command when it is picked. Auto-precharge is decided
at the pick from the registered queue, the state that stage 1 reads, so a
request admitted from that cycle on gets its page tag from the bank state
after the precharge. Both parts of the staleness rule are needed, as the two
planted faults of the staleness rule above show.

The models leave out multi-line bursts, more than two ports and lines, more
than three bursts in the message model and four requests in the cycle model,
a second switch, the second channel, port caps above one, timing parameters
(the cycle model only has bank state and phase placement), the regulators'
tiers and urgency (only the hard limit), refresh, power states and reset. The
cycle model also leaves out the read return buffer and its reservation, the
commands that reach the PHY interface by another path and wait for an empty
issue register, and the scheduler clock enable. With two banks the staleness
rule leaves no column command for the cycle after an ACT on phase 1, so the
phase check sees the ACT-2 spill only against the commands of its own pick. The
cycle model computes a new entry's link and tags in its admission cycle. A
queue that computes them one cycle later, from registers, must keep the entry
ineligible until then, and that stage is covered by the queue's own tests
only.
Starvation under an endless stream of requests is not checked, because the
models check only that the system can finish. Those points are left to the
testbench and the formal proofs.

Test plan
---------

The top-level tests below run on the testbench of the whole block with the
bound checkers of every unit. Each one checks every read against the
transaction-level memory model, every command against the device model's
timing and power-state rules, and every switch blackout against its budget as
`Frequency switch`_ defines it, by the watch below. In every top-level test
the device model also counts the refresh debt itself, from the programmed
interval in controller cycles, scaled by the MR4 code it last returned, and
from the refresh commands it receives, with the settings the test wrote on the
APB. It starts its first interval and applies each MR4 code when `Refresh`_
says. It restarts the interval after a write of REF_CTRL or REF_INTERVAL when
the register file takes the write, two to four cycles after the ``pclk`` edge
that samples PENABLE high, and counts again, in the new units, the refresh
commands that show on the DFI after that cycle and before the end of the APB
transfer. As the controller does, it freezes the debt from
the cycle before SRE shows on the DFI up to the cycle before the first command
slot at or after tXSR from the SRX, in which a REFAB may show on the DFI, with
tXSR and the slots of the timing set and rate in force at the SRE. An interval
that ends in that span adds nothing. Its ticks then fall in the cycles of the
controller's. This matters because an interval that ends inside the span on
one side and outside it on the other changes the count for good. Its interval
timer runs on in self-refresh and counts whole cycles, which a faster MR4 code
halves as `Refresh`_ says. With PER_BANK set it
counts a REFAB as a whole round of REFPB, because it refreshes every bank.

The device model reports a debt above DEBT_LIMIT that lasts more than 16
cycles (the phase of the controller's interval timer), and a credit beyond
CREDIT plus one that lasts as long. It makes two exceptions, for which the
testbench reads the sequencer's commands, and whether the channel's active
copy is empty, from the sequencer's bound checker. After a REFAB with
PER_BANK set that the sequencer requested, or one that issued where
DEBT_LIMIT plus CREDIT is below 16, no credit is reported. After a refresh
command that the sequencer requested while the channel's active copy
was empty (a REFPB with PER_BANK set, a REFAB with it clear), the credit may
reach the self-refresh threshold of `Frequency switch`_ where that lies below
minus CREDIT, plus one. The model takes the lowest threshold of a switch to
either rate other than the active one, because it does not know the target.

The device model holds every MR4 read to the bound of `Refresh`_, counted
from its request with T_MR4 at the rate of the request. A read that still
waits at the self-refresh entry of a switch is taken as requested after the
swap, like one that falls due then. A REF command counts as urgent when the
table of `Refresh`_ makes that command urgent at the debt before it or one
more, and the spacing of a command issued just before the request is left out
as well. A read that such a REF command drops is taken as dropped from the
cycle in which the debt reached the urgent level, which for a REFAB with
PER_BANK set can be an interval or more before the debt at which the REFAB
issues.

The blackout watch of the testbench measures every switch as
`Frequency switch`_ defines it. It takes arming, the swap and the value that
CNT_BLACKOUT_MAX takes from the sequencer probe, which
`Checkers in the simulator`_ describes, and everything else from the DFI and
the device model:

- The last data transfer ends in the cycle that holds the last data slot on
  the device bus of either channel. That slot lies RL minus PHYRDEN CK (WL
  minus PHYWRDATA CK for a write) of the old rate after the slot of the last
  ``dfi_rddata_en`` or ``dfi_wrdata_en``, MRR data included, and at 1600 MT/s
  it takes two cycles.
- A refresh is mandatory at arming when the device model's debt of its
  channel is at the urgent level of `Refresh`_ in the cycle of arming. It is
  the first REFAB or REFPB of that channel from arming on, and it ends tRFCab
  or tRFCpb of the old timing set after its command. The model's count can
  lead or trail the controller's by one for 16 cycles around an interval end,
  so where an interval ends that close to arming, the watch accepts either
  reading.
- The blackout counts the cycles after the latest of these ends, or from the
  cycle of arming on, up to and including the swap.

For every switch the watch requires the value that CNT_BLACKOUT_MAX takes to
equal its own figure, and a read of CNT_BLACKOUT_MAX to equal the longest
figure since the last clear. Every blackout must stay within the budget of
the requirements, 64 cycles plus tXSR plus the relock, where the relock is at
least tFC of the new timing set, and within the bound for any relock that
`Frequency switch`_ gives where the relock is shorter. Where the settings
at arming break the switch rules of `Refresh`_ and REFAB or REFPB commands
of step 4 fall inside the blackout, the watch adds their time to both, as
`Frequency switch`_ gives it from the commands of each channel between the
start of the blackout and its SRE. Where the settings keep the rules, such
commands get no allowance. The watch judges the rules for a switch to each of
the other two rates, because they cover every profile. It computes each room
from REF_CTRL, REF_INTERVAL and the tXSR and tZQLAT that the test wrote to
the profile, without the sequencer's limit of 15, so that a room above 15
breaks the rules. At arming it also requires the lowest threshold with that
limit to equal the device model's. The reading from the DFI alone that `Frequency switch`_ describes is held to the same limits where
the blackout starts at the end of the data and the first queue command comes
within 8 cycles of the swap, which shows that the shadow copy held work then.
Every test reports each switch with its steps, its figure, its counter value,
its budget and its bound. An error that names a MISSION MISS is a blackout over the budget of
the requirements, and one that names a BOUND BROKEN is a blackout over the
bound for any relock.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - What it checks
   * - ``top_governor_large``, ``top_governor_small``
     - large, small
     - The governor and power settings are written once. Load falls from
       heavy to about 5% of the peak and then to nothing, and rises again,
       with no APB write. The governor must step 6400 to 3200 to 1600 and back
       to 6400, power-down, self-refresh and deep sleep must be entered, and
       every governor switch must follow from the busy data slots that the
       testbench counts per window (quiet windows in a row after the last
       swap for a step down, a window above HIGH for a step up). A run of
       clearly quiet or clearly busy windows without a step is an error. Two
       software requests made while a governor switch runs must be held, and
       the later target taken after it. AW and AR ready may stay low during a
       switch only for a full shadow copy.
   * - ``top_counters_large``, ``top_counters_small``
     - large, small
     - Random bursts of every type on every port, with error bursts. The
       per-port read and write bytes, latency sum, count and maximum must
       equal the testbench's counts from the AXI handshakes, at rest and
       within the bounds of a read made under traffic or a clear made under
       traffic. The residency counters must match the device model's time in
       each power state, CNT_SWITCHES the switches seen on the DFI plus the
       requests to the active rate, and CNT_BLACKOUT_MAX the longest blackout
       that the watch measured. A clear at rest clears every counter.
   * - ``top_mixed_large_a``, ``top_mixed_large_b``,
       ``top_mixed_small_a``, ``top_mixed_small_b``
     - large, small
     - Long random runs on two seeds per build. INCR, WRAP and FIXED, narrow
       and unaligned bursts on every port with random R and B backpressure,
       software and governor switches, all-bank and per-bank refresh, MR4
       rate changes, RFM, power states from idle timers, bucket rewrites and
       profile rewrites under their commit bit. Each kind of event must
       happen at least once, and RD and WR commands of both BL16 and BL32
       must be seen at each of the three rates. After the random epochs a
       final epoch drives whatever they missed, each goal within a bound:
       line and half-line reads and writes at each rate that lacks one (with
       the governor off), an idle spell above the governor's floor until the
       governor switches, and the missing burst kinds, power-down entry or
       profile rewrite. The ``_b`` runs program a
       second hash, in which line address bit 0 alone selects the channel,
       so consecutive lines go to different channels. Every run first checks
       that eight consecutive lines reach the channel, bank group, bank and
       column that the hash gives, and then reads rows of one bank until its
       activation count crosses the RFM threshold.
   * - ``top_refresh_guarantee_pb_s1``, ``top_refresh_guarantee_pb_s2``,
       ``top_refresh_guarantee_ab_s1``, ``top_refresh_guarantee_ab_s2``
     - large
     - Every port reads and writes random lines of one row in every bank
       (page hits), in write-heavy and read-heavy phases, then four hot lines
       (two of them in one bank, one in another row of that bank), with RFM at
       a low threshold. It runs at 6400, 3200, 1600 and 6400 MT/s again, with
       per-bank (``_pb``) or all-bank (``_ab``) refresh, on two seeds each.
       The refresh debt that the device model counts must never exceed
       DEBT_LIMIT, and RFM must be issued on both channels.
   * - ``top_mr4_temperature``
     - large
     - The device temperature steps under traffic through the MR4 codes for
       x1/2, x1/4, the high alarm, back to x1, then x2, x4, the low alarm and
       x1, with all-bank refresh and an MR4 interval of 1,000 cycles. Each
       alarm is raised on one channel only. The controller must read MR4
       within one MR4 interval of each change, with 256 cycles more for the
       MRR to find a cycle without a column command. The device model holds
       the refresh debt to DEBT_LIMIT and the credit to CREDIT plus two at the
       code it last returned, so that the controller follows a slower code as
       well as a faster one. STATUS.MR4_ALARM must follow the alarm codes, INT_STATUS.MR4 and
       ``irq`` must rise with an alarm and hold until cleared.
   * - ``top_phy_maintenance_6400``, ``top_phy_maintenance_1600``
     - large
     - Booted at 6400 or 1600 MT/s, under random traffic, the device's
       oscillator count drifts up on one channel and down on the other, and
       reverses on channel 0 halfway. The PHY model raises PHY updates about
       every 4,000 cycles and answers every handshake after a random delay,
       and PHY_CTRLUPD is 3,000 cycles. OSCSTART must come every
       PHY_OSC_INTERVAL (at most 200 cycles late), the MRR of MR35 and MR36
       within PHY_OSC_RUNTIME plus 200 cycles and not before the run ends,
       controller update requests PHY_CTRLUPD apart (64 cycles early to 256
       late, for the wait for an idle bus), a retraining request within
       100 cycles of the first count that differs from the baseline by more
       than PHY_OSC_THRESH and never otherwise, and INT_STATUS.DRIFT with it.
       No command and no data enable may fall inside an update window.
   * - ``top_read_order_ids``
     - large
     - One port reads on ID A a line of a bank that another port keeps busy
       with row misses, then on ID B lines of idle banks, then more bursts on
       both IDs. In every other round A's burst starts in an idle bank before
       its slow line, and B is posted once A's first line has been read, so
       A's R beats can start first. Every line read holds known data. Bursts
       of one ID must complete in AR order, and a burst of B whose data came
       from the DRAM well before A's slow line must not wait for A.
   * - ``top_deep_sleep_admission``
     - large
     - Both channels reach deep sleep. Every port then posts single-line reads
       and writes on both channels, more reads than a channel's read queue
       holds. Until a channel issues its first RD or WR after the exit, AR
       and AW ready of a port may stay low longer than 8 cycles only when the
       port has reached its cap in that channel, the channel's queue is full
       or the reorder buffer has no room. After tXDSM every read must return
       the right data.
   * - ``top_governor_race_small``
     - small
     - These three tests run the PHY model with a relock of at least 110
       cycles, longer than tFC, so that a blackout over budget in them is
       not the known short-relock case. The governor steps 6400 to 3200 after one quiet window, and the
       testbench learns from switches at rest how long after a swap its
       request comes. Software then requests 1600 at 25 offsets, one cycle
       apart, around the governor's request. Each trial must end at 1600,
       either by one switch (software first, or both in one cycle) or by the
       governor's switch and then the held software switch. The outcomes must
       change once, from the first kind to the second, as the offset grows.
   * - ``top_governor_ds_exit_large``, ``top_governor_ds_exit_small``
     - large, small
     - The governor's step-down time after a swap is learned with the power
       states off. With them on, the channels reach deep sleep, and a read
       wakes them about 400 cycles before the governor's request, so the
       request arrives during tXDSM. The step down must come after the exit
       time and within one window of it, with every read correct.
   * - ``top_governor_queue_large``, ``top_governor_queue_small``
     - large, small
     - At 1600 MT/s every port keeps one-line reads to one bank of channel 0,
       so the read copy fills while the busy slots stay below HIGH. With
       QUEUE_HIGH above the queue depth there must be no step for six
       windows. With QUEUE_HIGH at half the depth the governor must step up
       to 3200, and a window before the request must hold more than
       QUEUE_HIGH entries on average, counted from the ports as reads
       accepted minus RD commands per port, at most the port's cap.
   * - ``top_switch_debt_limit_ab``, ``top_switch_debt_limit_pb``,
       ``top_switch_debt_limit_small``
     - large, small
     - DEBT_LIMIT is 1, MR4 reads are off and REF_INTERVAL alternates between
       201 and 205 cycles for all-bank (``_ab``, ``_small``) and 101 and 105
       cycles for per-bank refresh (``_pb``), above W at every rate. Every port
       keeps eight one-line reads and writes queued in four rows of every
       bank, so refresh is postponed to the limit. Nine switches (twelve with
       per-bank refresh) go from each rate in turn. Each rewrites REF_INTERVAL,
       which restarts the debt, and starts its SWITCH write so that the first
       ``pclk`` edge that samples its PENABLE high comes 7 cycles after the
       device model's first tick of the new interval, before its urgent
       refresh. An urgent refresh can
       still find its banks closed and issue at once, so where no switch has
       started at the limit the test goes on with more switches, up to three
       times as many, and fails if none does. The device model must count no
       debt above DEBT_LIMIT, every read and a final read of every line the
       test wrote must match the memory model, and every blackout must stay
       within its budget. ``switch_at_debt_limit`` must be hit at least once.
   * - ``top_switch_arm_mandatory``, ``top_switch_sre_tick``
     - large
     - All-bank refresh with DEBT_LIMIT 1 and CREDIT 0, so that the
       preparation can only pull the debt down to zero and one interval end
       makes refresh mandatory. MR4 reads and power states are off and no
       traffic runs. The cycles from a REF_INTERVAL write to arming are
       learned for 6400 to 3200 and 3200 to 6400 MT/s, with the request a
       fixed number of ``pclk`` edges after the write. Then switches
       alternate between the two, each after a REF_INTERVAL write that puts
       the first interval end a chosen number of cycles from arming: 6 to 2
       cycles before it in ``top_switch_arm_mandatory``, and from 1 cycle
       before to 4 after it in ``top_switch_sre_tick``, around the
       self-refresh entry. In the first test a switch counts as armed with
       refresh mandatory when the refresh manager's ``mandatory`` signal,
       read through its plan cover checker, is high in the cycle of arming
       and the device model's debt is at its urgent level then, because the
       device model's tick is known only to within a cycle or two of the
       controller's. At least one switch must be armed so, a refresh must
       issue from its arming on, and CNT_BLACKOUT_MAX must count from the end
       of that refresh. In the second test at least one interval must end
       within two cycles before SRE shows on the DFI. In both the device
       model must count no debt above DEBT_LIMIT, and the watch holds every
       switch to its limit.
   * - ``top_switch_shadow_line``, ``top_switch_shadow_line_small``
     - large, small
     - In each of three switches, thirty writes to other rows of one bank
       are admitted first, then a write of line L in that bank. Once the
       preparation shows on the DFI, another port reads L, so that the read
       enters the shadow copy while the write still waits in the active copy.
       The read must return the written data, and the WR of L must issue
       after the read was accepted in at least one round.
   * - ``top_switch_fast_relock_large``, ``top_switch_fast_relock_small``
     - large, small
     - The PHY model draws its relock from 20 to 40 cycles, so that with its
       handshake latency every relock stays well below tFC. Six switches
       run every ordered pair of the three rates, every other one under
       traffic and the rest at rest, so that some blackouts start at arming.
       Every switch is held to the budget of the requirements whatever its
       relock, so these tests fail by design with a MISSION MISS on each
       switch, and a BOUND BROKEN would be a fault. Every read must return
       the right data, and CNT_BLACKOUT_MAX must match the watch.
   * - ``top_refresh_rules_large``, ``top_refresh_rules_small``
     - large, small
     - Per-bank refresh at the tests' per-bank interval, whose quarter is
       below W for REFPB while the programming rules hold, runs under
       traffic with MR4 code 101, so refresh must fall back to REFAB. With
       code 100, PER_BANK and REF_INTERVAL are then rewritten four times under
       traffic, twice with ENABLE cleared around the change, each setting
       within the programming rules. The device model restarts its count at
       each rewrite and must count no debt above DEBT_LIMIT. MR4 reads with an
       MR4_INTERVAL of 1,000 cycles must come at most MR4_INTERVAL plus two
       T_MR4 plus one W apart.
   * - ``top_refresh_pull_in``
     - large
     - Per-bank refresh at the tests' per-bank interval with DEBT_LIMIT and
       CREDIT 8, MR4 reads every 400 cycles, power-down and self-refresh. In
       six rounds the device's MR4 code is set (4, 2, 4, 3, 4 and 5), light
       traffic runs, the idle channel pulls refresh in and parks, and traffic
       comes back. The device model must flag no credit beyond CREDIT plus
       one outside the exemption after a REFAB, no debt above DEBT_LIMIT and
       no MR4 read later than T_MR4, the pull-in must reach CREDIT and each
       channel must enter self-refresh.
   * - ``top_mr4_pull_in_3200``, ``top_mr4_pull_in_6400``
     - large
     - Booted at 3200 or 6400 MT/s, with per-bank refresh and MR4 reads every
       131 cycles. In eight rounds, steady traffic postpones refresh, and
       then the idle channel pulls a long run of REFPB in, tpbR2pbR apart,
       while MR4 reads fall due at moving offsets against that spacing. The
       device model must hold every MR4 read to T_MR4 and count no debt
       above DEBT_LIMIT.
   * - ``top_refresh_readme_set``
     - large
     - The README's refresh settings (per-bank refresh every 97 cycles,
       DEBT_LIMIT and CREDIT 8) with MR4 reads, power-down, self-refresh,
       PHY-requested updates every 2,500 cycles, controller updates every
       2,000 cycles and oscillator runs every 1,500 cycles all on, at MR4
       codes 3, 4 and 3. Light traffic lets the channel park between
       requests, and bursts on hot rows postpone refresh and stop at once, so
       that the channel parks soon after. A last phase keeps hot rows at
       code 4 and raises a PHY update 0 to 7 cycles after each tick that makes
       the fallback REFAB urgent. The device model must count no debt above
       DEBT_LIMIT, and each channel must enter self-refresh. The testbench
       measures the PHY's longest drop of ``dfi_lp_ack`` and the most cycles
       that update windows hold the bus within REF_INTERVAL, and the settings
       must keep every programming rule of `Refresh`_ with those figures.
   * - ``top_switch_debt_room``
     - large
     - Per-bank refresh every 97 cycles with MR4 reads on, so the
       self-refresh room of a switch counts intervals of a quarter of
       REF_INTERVAL (6 or 7 of them), and DEBT_LIMIT 2, below the room and
       below the 3 that `Refresh`_ asks for with MR4 reads on. Six
       switches go through every rate under traffic, with device MR4 codes
       3, 4 and 5. The self-refresh threshold is below zero, so the sequencer
       must pull refresh in below zero before self-refresh entry. The device
       model must count no debt above DEBT_LIMIT across every switch.
   * - ``top_sr_walk_due``
     - large
     - All-bank refresh every 400 cycles, which keeps every programming rule,
       with CREDIT 0 and DEBT_LIMIT 1, so that every tick makes refresh
       urgent, and power-down after 8 and self-refresh after 40 idle cycles.
       In 32 rounds one read per port wakes the channels, and they walk into
       self-refresh again. Each read is timed from the device model's next
       tick on channel 0, so that the tick falls 0 to 15 cycles after the
       walk starts. An interval must end on at least one walk, the walk must
       stop for the urgent refresh, and the device model must count no debt
       above DEBT_LIMIT.
   * - ``top_switch_refpb_threshold``
     - large
     - Per-bank refresh every 84 cycles with MR4 reads on and device MR4
       code 3, DEBT_LIMIT 1 and CREDIT 4, so that the room is 7 quarter
       intervals at every rate and the self-refresh threshold, -6, lies more
       than one below minus CREDIT. Six switches through every ordered pair
       of rates are requested at rest, just after the idle channels have
       pulled the debt in to minus CREDIT again after a tick, so that the
       preparation can issue no REFAB and the empty active copies start no
       pull-in. Before each SRE every channel must get at least two REFPB
       from the sequencer once its active copy is empty, and no REFAB, and
       the device model's debt at the SRE must be the threshold, give or
       take one for the phase of the controller's interval timer. The device
       model must report no credit beyond what `Frequency switch`_ allows
       and no debt above DEBT_LIMIT.
   * - ``top_switch_refpb_short_interval_large``,
       ``top_switch_refpb_short_interval_small``
     - large, small
     - Per-bank refresh with MR4 reads on and device MR4 code 100,
       REF_INTERVAL 95 or 94, DEBT_LIMIT 3 and CREDIT 13, with power-down
       and update windows off. The intervals of 47 cycles are shorter than
       tRFCpb, the room is 7 and the threshold -4, so only the switch rule
       that DEBT_LIMIT be at least the room minus 1 is broken. Eight switches
       run between the three rates. Four of them, from 6400 and 3200 MT/s,
       are aimed. Once the idle channels have pulled refresh in to minus
       CREDIT, a write of the other REF_INTERVAL restarts both debts at
       zero, and it is made again where a REF command shows on the DFI
       during the APB transfer or in the two cycles after it. The switch is
       requested on a REFPB of the idle pull-in after which the device
       model's intervals take channel 0 to -3 at arming and every channel to
       -3 or below, from the cycles to arming that a switch at rest of the
       same pair of rates measured. From the restart to the request, the
       device model's debt may differ from a count of its intervals and the
       REF commands on the DFI for at most two cycles at a time. Reads posted
       after arming must wait in the shadow copy and be served. Every switch
       must end within 3,000 cycles of arming. Before each SRE a channel may
       get at most one REFAB and the number of REFPB that
       `Frequency switch`_ gives, its debt must be at most the threshold, and
       the blackout must keep the watch's limit with the time of those
       commands.
       At least one aimed switch must arm at -5 to -3 on channel 0 and pay
       REFPB before SRE inside the blackout, and the device model must count
       no debt above DEBT_LIMIT.
   * - ``top_sr_exit_due_pb``, ``top_sr_exit_due_ab``
     - large
     - CREDIT 0 and DEBT_LIMIT 1, power-down after 8 and self-refresh after
       40 idle cycles, and an interval shorter than ceil(tXSR) + W but longer
       than W: per-bank refresh every 90 cycles (``_pb``), or all-bank
       refresh every 200 cycles with a tXSR of 600 ns in every profile
       (``_ab``). In 32 rounds the channels park, and one read per port wakes
       them. In even rounds the read is timed so that the device model's
       next interval ends 0 to 15 cycles after the SRX, and in odd rounds so
       that it ends on the walk into self-refresh, as in ``top_sr_walk_due``.
       At least 16 intervals per channel must end after an SRX before tXSR
       has passed, at least one of them within 16 cycles of the SRX, and an
       interval must end on at least one walk. Each channel must enter
       self-refresh at least 16 times, and the device model must count no
       debt above DEBT_LIMIT.
   * - ``top_switch_fast_mr4_pb``, ``top_switch_fast_mr4_ab``,
       ``top_switch_fast_mr4_small``
     - large, small
     - The README's refresh settings with MR4 reads every 1,000 cycles, per
       bank (``_pb``, ``_small``) or all bank (``_ab``), and device MR4 code
       101, the fastest refresh rate, which the controller must have read
       before the first switch. Six switches run every ordered pair of the
       three rates under steady traffic with three bursts open per port, and
       the PHY relocks in no less than tFC. Every switch must drain requests
       of its active copies, be held to the budget of the requirements with
       no allowance, and have no REFAB or REFPB between the start of its
       blackout and its SRE. The device model must count no debt above
       DEBT_LIMIT, and CNT_BLACKOUT_MAX must match the watch.
   * - ``top_switch_long_drain``, ``top_switch_long_drain_ch1``,
       ``top_switch_long_drain_small``
     - large, small
     - The settings of ``top_switch_fast_mr4_pb``, with every port keeping 4
       to 16 one-line reads open to rows of bank 0 that were written first,
       so that nearly every read costs tRC. In ``_ch1`` the reads go to
       channel 1 alone, so that channel 0 empties early and owes refresh
       while channel 1 still drains. Twelve switches, two on every ordered
       pair of rates, must all drain for at least 14 intervals of a quarter
       of REF_INTERVAL, and each is held to the budget of the requirements
       with no allowance. The testbench reports, for each switch, the
       refresh commands after the start of its blackout and those still
       running at it.
   * - ``top_switch_pull_in_edge``, ``top_switch_pull_in_edge_small``
     - large, small
     - The settings of ``top_switch_fast_mr4_pb``, with 24 switches of short
       drains through every ordered pair of rates. Before each one the idle
       channels pull refresh in to CREDIT, reads with two, four or six
       bursts open per port raise the debt again, and the request follows
       channel 0's tick to a debt of -6 by 0 to 69 cycles, 3 more each
       round, so that the first pull-in of the drain falls close to its end.
       At least one switch must pull refresh in during its drain, and every
       switch is held to the budget of the requirements with no allowance.
   * - ``top_switch_rfm_drain_probe``
     - large
     - The README's refresh settings with per-bank refresh, MR4 reads and
       RFM at IMT 1 and MMT 3 (REF_DEC 4, RFM_DEC 1), so that nearly every
       bank that a drain opens is owed an RFMPB while the last requests
       wait. Eighteen switches, three on every ordered pair of rates, run
       under one-line reads and writes with three bursts open per port, and
       the PHY relocks in no less than tFC. Every switch is held to the
       budget of the requirements with no allowance, and no RFMPB issued
       before the start of a blackout may run past that start. At least one
       switch must have an RFMPB between arming and the end of its last
       data. The testbench keeps each bank's count from the DFI commands as
       the Refresh section defines it and fails an ACT issued at a count of
       MMT or more.
   * - ``top_switch_mr4_during_mrw``, ``top_switch_mr4_during_mrw_small``
     - large, small
     - Per-bank refresh at the tests' interval with MR4 reads every 1,500
       cycles, and no traffic, so the active copies are empty. The next MR4
       read falls due MR4_INTERVAL cycles after the last MRR on the DFI. Each
       switch is requested on the ``pclk`` edge that puts the preparation's
       first MRW a chosen number of cycles before that, from the lead of the
       first MRW after the SWITCH access learned at each rate, with the aim
       moved across the span of the MRW commands. A switch counts where the
       read fell due on every channel between the first and the last MRW
       before SRE. Six must count within 24 switches through every ordered
       pair of rates. The device model holds every MR4 read to T_MR4, and
       the PHY relocks in no less than tFC.
   * - ``top_switch_rfm_drain``, ``top_switch_rfm_drain_small``
     - large, small
     - Per-bank refresh with RFM at an IMT of 4 (MMT 16, REF_DEC 4, RFM_DEC
       8). Every port keeps 3 to 8 one-line reads open, alternately to rows
       of bank 0, so that nearly each costs an ACT there, and to written
       lines spread over the other banks. Switches run through every ordered
       pair of rates until six have had, on a channel, an RFMPB after arming
       followed by one to four RD or WR of the drain before the SRE, within
       18 switches. The PHY relocks in no less than tFC, and every switch is
       held to the budget of the requirements.
   * - ``top_pde_after_refpb``, ``top_pde_after_refpb_small``
     - large, small
     - Per-bank refresh at the tests' interval, MR4 reads off and power-down
       after 8 idle cycles, booted at 6400 MT/s or, in ``_small``, 1600 MT/s.
       The idle channels hold the debt at minus CREDIT, so a pulled-in REFPB
       follows each interval end. The cycles from the device model's tick to
       that REFPB and from the access that sets PD_EN to the PDE are learned,
       and PD_EN is then set on the ``pclk`` edge that puts the PDE due one
       cycle after the REFPB plus an offset of -4 to +3, twice each, with a
       read to wake the channels after each trial. At least one trial must
       have the PDE due one or two cycles after the REFPB on the DFI, each
       channel must enter power-down in every trial, and the device model
       must flag nothing.
   * - ``top_update_after_mrr``, ``top_update_after_mrr_small``
     - large, small
     - MR4 reads every 600 cycles on idle channels, booted at 6400 MT/s or,
       in ``_small``, 3200 MT/s. The PHY model's update request is placed
       from the next due MR4 read at an offset of -4 to +3, twice each, and
       the window falls due in the cycle after the request rises. A
       controller update begins in the cycle in which the controller has
       stopped issuing for it, which on a channel with no data in flight is
       the cycle its request rises, and the next one falls due PHY_CTRLUPD
       + 2 cycles later. In each of 16 trials, an update placed half an MR4
       interval from the reads gives the start, and PHY_CTRLUPD is then
       rewritten to put the next update due at the next MRR plus an offset
       of -4 to +3, twice each. At least one PHY update and one controller
       update must fall due one or two cycles after an MRR on the DFI, no
       controller update request may come before its due cycle, no MR4 read
       may be later than T_MR4, and the device model must flag nothing.
   * - ``top_sre_after_refpb``, ``top_sre_after_refpb_small``
     - large, small
     - The settings of ``top_switch_refpb_threshold``, so that before each
       SRE the sequencer pulls refresh in with REFPB and the SRE falls due in
       the cycle after the last of them. Sixteen switches through every
       ordered pair of rates are requested 0 to 7 cycles after the idle
       channels' pull-in that follows a tick, eight at rest and eight behind
       three reads per port. A channel counts where its last REFPB before SRE
       came after arming and at least 64 cycles after its last RD or WR, and
       at least one must count. The device model must flag nothing and count
       no debt above DEBT_LIMIT, and the watch holds every switch to its
       limit.
   * - ``top_slice_reset_ready_large``, ``top_slice_reset_ready_small``
     - large, small
     - Every port presents AW, W and AR from the first cycle of a reset of
       both domains, through its release and until initialization is done,
       and again after a ``clk`` reset alone in mid-traffic, once the
       masters have dropped their open bursts. Every ready must be low in
       each reset cycle. No AW, W or AR may be accepted before the ZQLATCH
       of initialization or earlier than two cycles before the INIT_DONE
       interrupt, each must be accepted within 8 cycles of the interrupt,
       and the written lines must read back. After a ``pclk`` reset alone in
       mid-traffic, a write and a read presented in the first cycle after
       the release must complete with the right data, and the first APB
       read must complete normally.
   * - ``top_slice_quiesce_map_large``, ``top_slice_quiesce_map_small``
     - large, small
     - On each port in turn, a write whose AW is accepted and whose W beats
       are held keeps STATUS.QUIESCENT at 0. A write of any MAP register
       must get PSLVERR and leave the register unchanged, and once the write
       has completed and QUIESCENT is 1 again the same writes must take
       effect. Then 52 trials present an AW without its W, or an AR, from
       9 cycles before to 16 cycles after the ``pclk`` edge that samples
       PENABLE high for a MAP_CAPACITY write. The register file takes the
       write two to four cycles after that edge, so a request accepted up to
       one cycle after the edge must make it refuse the write, a read only
       while its RD is still to come 10 cycles after the edge. A request
       accepted five or more cycles after the edge must not. MAP_CAPACITY
       must read back the value that the response implies.
   * - ``top_slice_full_rate``
     - large
     - Every port holds AW, W and AR valid with back-to-back single-beat
       writes and reads that alternate between the channels, first all
       ports at once and then each port alone. AW must be accepted in every
       cycle in which fewer than four accepted write bursts lack their last
       W beat. With one port alone, AR must be accepted in every cycle in
       which the port's accepted and unreturned read lines leave 64 reorder
       lines free and its lines accepted to each channel, less that
       channel's RD commands, stay three or more below its cap. W must be
       accepted likewise, counted on WR commands, while its beats follow
       accepted AWs without a gap. The test prints the handshakes against
       those cycles, and every read must match the memory model.
   * - ``top_pair_bg_6400``, ``top_pair_bg_1600``
     - large
     - Booted at 6400 or 1600 MT/s, every port reads sequential lines, which
       alternate bank groups and wrap over 2,048 written lines, then random
       lines, then eight rounds of one read to a new row in every bank of
       both channels on an idle block. RD commands to other bank groups must
       follow each other tCCD_S apart, an ACT must follow another tRRD apart
       in the rounds, every command at 1600 MT/s must lie on phase 0 of
       cycles of one parity, and the device model and checkers must flag
       nothing. At 6400 MT/s the sequential part must keep each channel's
       data bus at least 90% busy and the random part at least 70%. The
       test prints both figures at each rate.
   * - ``top_rrb_one_line``, ``top_rrb_one_line_small``
     - large, small
     - Booted at 3200 MT/s with RL and PHYRDEN 44 CK above the README's set
       (53 and 51 CK), so that the reads one channel can have in flight
       outnumber the lines of its read return buffer. With R held on the
       last port for 4,000 cycles, that port must accept at least 128 and at
       most 132 read lines, and reads of another port on the same channels
       must complete meanwhile. Then ports 0 and 1 read 2,400 half lines of
       channel 0, bank groups in turn, so that each RD could follow the one
       before tCCD_S apart if the buffer had a free line. Every read must
       return the right data within the bound of the test, channel 0 must
       issue one RD per read, and at some point it must hold 31 or more reads
       issued and not yet returned on R, with R always ready.
   * - ``top_lat_limit_small``, ``top_lat_limit_3200_small``
     - small
     - Booted at 6400 or 3200 MT/s with RL, WL and PHYRDEN at 54 CK and
       PHYWRDATA at 52 CK in every profile. While the ports write 4,032
       lines, a write of 55 CK and one of 0xFFFF to each of these registers
       of every profile, and one of 1 CK below the lower limit of PHYRDEN
       and PHYWRDATA, must get PSLVERR and leave the register unchanged.
       Then 900 single-line, half-line and four-line reads among 300 line
       writes on random ports must complete with the right data, and the
       channel must have issued RD and WR commands.
   * - ``top_low_power_floor``, ``top_low_power_floor_seed35``
     - large
     - The load, settings and seeds (32 and 35) of ``top_low_power`` and
       ``top_low_power_seed35``. Single-line requests at 5% of the peak line
       rate, one write in three, run with the README's refresh settings,
       power-down after 8 idle cycles and a wake hold of 320 cycles or 6
       requests. Over 60,000 cycles after 5,000, each channel's share of
       cycles in power-down or self-refresh and its share with the
       scheduler's clock enable low must each reach a floor, to a tenth of a
       percent, and the clock-off share must also reach the requirements'
       60%. The floors are figures stated earlier for these runs. In the
       simulator of CI they are, for channel 0 / channel 1, 54.4% / 55.4%
       clock off and 51.4% / 50.7% parked at seed 32, and 55.9% / 56.3% and
       52.4% / 52.0% at seed 35. Verilator draws another random load and has
       its own floors, 56.1% / 55.4% and 51.6% / 51.8% at seed 32, and
       55.2% / 54.4% and 50.4% / 50.9% at seed 35. A seed without floors
       fails. Every read must return the right data within the wake bound
       plus 150 cycles, and the residency counters must match the DFI
       commands. The residency target of 70% is judged by the other two
       tests, not here.

Cover points
~~~~~~~~~~~~

Each corner case below is reached by a top-level test and marked by a cover
point that ``dv/checkers/chn_plan_cov.sv`` binds into the design. ``make
coverage`` fails unless a test that passes under Verilator hits every cover
point of this table.

A switch armed while the refresh debt is at its limit is a switch whose
sequencer takes the request with the debt at DEBT_LIMIT. Arming is the first
step of a switch in that case, which here is the start of the preparation, so
``switch_at_debt_limit`` marks that moment and not the later step named Arm.
The testbench computes it from the device model's count and the APB write of
SWITCH. The register file takes the write two to four cycles after the
``pclk`` edge that first samples PENABLE high and passes it on in that cycle
or the next, so the testbench takes the window of the start from one to six
cycles after that edge. The count must have stood at DEBT_LIMIT since 16
cycles before that window (7 cycles in the first interval after a
REF_INTERVAL write), with no refresh command up to its end.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Situation
     - Test
   * - ``switch_at_debt_limit``
     - A switch starts while a channel's refresh debt is at DEBT_LIMIT
     - ``top_switch_debt_limit_ab``, ``top_switch_debt_limit_pb``,
       ``top_switch_debt_limit_small``
   * - ``switch_from_deep_sleep``
     - A switch is requested while channel 0 is in deep sleep
     - ``top_switch_deep_sleep``
   * - ``shadow_read_behind_active_write``
     - A read enters the shadow copy while a write of the same line is still
       in the active copy
     - ``top_switch_shadow_line``
   * - ``rfm_mid_write_batch``
     - A bank's activation count crosses the RFM threshold during a write
       batch
     - ``top_rfm_write_batch``
   * - ``bucket_reprogram_under_traffic``
     - A port's bucket rate or burst size is rewritten within 16 cycles of a
       token being taken
     - ``top_bucket_reprogram``

Formal proofs
-------------

``make formal_full`` runs the SymbiYosys proofs through ``formal/run.sh``,
and ``make formal`` runs one proof of each property. Each
proof is a harness in ``formal/`` that drives one unit with every input its
environment can give, at four-entry queues and two banks. The same properties
are written again as concurrent assertions in a bound checker in
``dv/checkers/``, which the simulator runs in the tests listed below. A proof
that ends undecided, in an error or past its time limit counts as failed.

Timing and power-state rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The timing proof shows that every command the timing engine declares ready
keeps every rule of this specification: each timing parameter of the table
under `Timing parameters`_ (tXDSM included),
the power-state and bank-state rules, the phase of each rate, the second CK
of an ACT, WCK running from its CASWS, and the rule that two transfers never
use one data slot, at the device (RL, WL) and at the DFI (PHYRDEN,
PHYWRDATA). An auto-precharge is checked as a PRE at the point where the
precharge becomes legal. The harness picks any command on either phase, as
long as the engine declares it ready and the pair follows the same-cycle rules
under `Phases and rates`_, and holds the pick in its own issue register, from
which the engine takes it in the next cycle. The readiness the harness reads
therefore includes the block of the held command.

Across a swap, a rule counts from the earlier command with the parameters of
the timing set that was active when that command issued. The CK between the
two commands are counted at the old rate up to and including the cycle of the
swap, and at the new rate from the cycle after it. The timing engine decodes
the rate one cycle late, so it counts the cycle after a swap from 6400 MT/s
as one CK, never as two. A counter still running at the swap would otherwise
expire one CK early. The SRX and ZQLATCH of a switch are timed with the old
set at the old rate, although the device already runs at the new rate, so
the swap itself starts tCMDPD of the new set. A PDE, SRE or DSE therefore
comes at least tCMDPD of the new set after the swap. The proofs take the
swap as a command for this rule.

The proofs are unbounded, by k-induction. The induction is strengthened with
invariants that relate every counter of the engine to the harness's own
elapsed-time counters: a counter's remaining time plus the time since each
event that loads it is at least that event's parameter. The harness keeps the
last event of each kind under each of the two timing sets, because within one
set the last event decides every rule. Further invariants equate the engine's
bank, power, rate and WCK state with the harness's reference state and
require the engine's data-bus maps to hold every slot the harness has seen
booked.

.. list-table::
   :header-rows: 1

   * - Proof
     - Bank addresses
     - Rate
     - Swaps
     - Method
   * - ``timing_6400``
     - 0 and 4
     - 6400 MT/s
     - none
     - k-induction, 4 steps
   * - ``timing_3200``
     - 0 and 4
     - 3200 MT/s
     - none
     - k-induction, 4 steps
   * - ``timing_1600``
     - 0 and 4
     - 1600 MT/s
     - none
     - k-induction, 5 steps
   * - ``timing_same_group``
     - 0 and 1
     - 6400 MT/s
     - none
     - k-induction, 4 steps
   * - ``timing_same_group_3200``
     - 0 and 1
     - 3200 MT/s
     - none
     - k-induction, 4 steps
   * - ``timing_same_group_1600``
     - 0 and 1
     - 1600 MT/s
     - none
     - k-induction, 5 steps
   * - ``timing_swap``
     - 0 and 4
     - any, changed at each swap
     - any number
     - k-induction, 4 steps
   * - ``timing_swap_group``
     - 0 and 1
     - any, changed at each swap
     - any number
     - k-induction, 4 steps

Bank addresses 0 and 4 lie in different bank groups, so those proofs check
tCCD_L and tWTR_L between column commands to one bank and tCCD_S and tWTR_S
between the two banks. Bank addresses 0 and 1 lie in one bank group, so
the three ``timing_same_group`` proofs and ``timing_swap_group`` check tCCD_L
and tWTR_L between the two banks, and tRRD between ACTs to two banks of one
bank group, at every rate.
The timing engine takes the bank-address step between its banks as a
parameter (``BANK_STEP``), which is 1 in both shipped builds. The engine, the harness and the bound checker each
take the bank group of a command from its bank address. The cover runs reach
a RD at exactly tCCD_S after a RD, and at exactly tWTR_S after a WR, of the
other bank group, the same at tCCD_L and tWTR_L between the two banks of one
bank group, an ACT at exactly tRRD after an ACT to the other bank of its bank
group, and an ACT after a swap from 6400 MT/s at exactly tRC of the old set,
which is longer than that of the new one. Two more cover runs reach the three
covers of one bank group with the rate held at 3200 MT/s
(``timing_cover_group_3200``, 14 cycles) and at 1600 MT/s
(``timing_cover_group_1600``, 22 cycles).

Every proof holds these settings:

- Each timing parameter lies in 0 to 15 CK, RL, WL, PHYRDEN and PHYWRDATA in
  0 to 15 CK, tXDSM in 0 to 3 units of 16 CK and PWR_WCK_IDLE in 0 to 7
  cycles. Both timing sets are arbitrary constants within these ranges, and
  neither is written.
- Without swaps the rate is fixed after reset.
- In ``timing_swap`` and ``timing_swap_group`` the harness swaps in any
  cycle that meets the sequencer's conditions, and the rate changes in
  exactly the cycle after each swap, to either other rate. The conditions
  follow from `Frequency switch`_: no command issues in the cycle of the swap,
  every bank is closed (``banks_closed``), WCK is stopped and no data slot is
  booked at the device or at the DFI. The bound timing checker asserts each
  of them in every test, and also that a swap changes the rate unless no
  command has issued since reset, as at the swap of initialization.
- The timing engine runs on the free clock, so clock gating has no part in
  this proof.

The swaps alternate between the two constant sets, so the swap proofs do not
cover a set that is loaded into a slot again while a counter of the slot's
earlier contents still runs. A whole switch lies between two swaps, and in
the simulator the bound checker takes each parameter from the set that was
in force at its event.

Queue swap
~~~~~~~~~~

The queue proof shows that a watched read and a watched write are each issued
exactly once, from the active copy and after their admission, that the copies
together hold each of them exactly as long as it is outstanding, and that
every column command names a valid entry of the active copy. The switch is
armed and swapped at any time the sequencer could, with the active copy
empty at the swap. The proof runs with two ports (``cmdq``) and with one
(``cmdq_one_port``).

The proofs are unbounded, by k-induction in 7 steps. The induction is
strengthened with invariants that are proved along with the properties:

- Each copy's read and write counts equal its valid entries.
- Each per-port count equals the port's valid entries in that copy, plus one
  for an entry of the port that issued in the previous cycle.
- The shadow copy holds no entry unless a switch is armed.
- The admission round robin points at an existing port.
- A watched request is outstanding at most once.
- In each copy, at most one entry of a line is its youngest.
- A hazard link whose target slot is valid with the generation the link
  recorded names an entry of the same line in the same copy, and never the
  linking entry itself. An entry admitted in the previous cycle, whose link
  is still being set, is exempt.

Every scheduler and port setting is an arbitrary value, fixed after reset.
The harness offers a reorder slot again only once its read has issued, and
the watched write's line likewise. The clock gates work as built. The proof
reads the latch gate of the RTL, and each register behind a gate is read as a
register of the free clock that loads at an edge only if the gate's enable
was high before it, which is what the latch gate does at the rising edge. The
power manager's two enables (``sched_clk_en`` and ``shadow_clk_en``) and the
refresh manager's wait flag (``ref_wait``) take any value in every cycle. The
cover run, at fixed small settings, reaches an issue of each watched request
from the new active copy after a swap, 6 cycles
from reset, also after cycles in which the scheduler's gate and the shadow
copy's gate were closed.

The bound checker states the same properties for every reorder slot and every
line at once. Several writes to one line may be outstanding in the simulator,
and the writes held for each line must then equal its outstanding writes.

Refresh debt
~~~~~~~~~~~~

The refresh proofs show that the debt of the refresh manager never exceeds
DEBT_LIMIT, and that the debt it reports to the sequencer and the status
registers never does either, from reset on, with and without a frequency
switch through self-refresh. The proofs are unbounded. The debt proofs use
property-directed reachability (PDR), and the tick proofs below use
k-induction in 3 steps.

.. list-table::
   :header-rows: 1

   * - Proof
     - DEBT_LIMIT
     - Shortest interval
     - Grant within
     - Wake within
     - Swap within
     - Room
   * - ``refresh``
     - 1
     - 24 cycles
     - 4 cycles
     - 4 cycles
     - 16 cycles
     - 1 interval
   * - ``refresh_limit2``
     - 2 to 15
     - 12 cycles
     - 2 cycles
     - 2 cycles
     - 4 cycles
     - 1 interval
   * - ``refresh_room2``
     - 1 to 15
     - 12 cycles
     - 2 cycles
     - 2 cycles
     - 16 cycles
     - 2 intervals
   * - ``refresh_mr4_jump``
     - 3 to 15
     - 12 cycles
     - 10 cycles
     - 2 cycles
     - no switch
     -

The shortest interval is REF_INTERVAL / 4, the interval at the fastest MR4
code, and the proof takes every REF_INTERVAL from four times the table's
value up to the largest that the register holds. Every other refresh setting
(ENABLE, PER_BANK, MR4_EN, RFM_EN, CREDIT, MR4_INTERVAL and the RAA fields)
is an arbitrary value, and every setting is fixed after reset. MR4 reads
return any code at any time, and initialization completes at any time, once.
The harness models its environment as follows:

- The scheduler grants a refresh request within the table's grant bound, on
  phase 0, with no other command on that phase. Other traffic issues no
  refresh or RFM, and an ACT only in the active state, to a bank that is
  closed and that the refresh manager does not block.
- The power manager takes only legal power-state steps, and enters
  self-refresh with every bank closed. It enters power-down only with no
  refresh due and no switch armed, and self-refresh outside a switch only
  with no urgent refresh in the cycle before. It wakes the device from
  power-down within the table's wake bound once refresh is near or urgent or
  an MR4 read or RFM is due. The timing engine's readiness for a REFAB,
  which ends the freeze after a self-refresh exit, takes any value in any
  cycle.
- The switch sequencer arms and swaps only with the device active. While a
  switch is armed, it enters self-refresh once, with a signed debt of at
  most DEBT_LIMIT minus the table's room, which lies below zero where
  DEBT_LIMIT is smaller than the room. No ACT issues from that entry to the
  swap. The device stays active from the self-refresh exit to the swap, and
  the swap comes within the table's swap bound of the exit. That bound is
  shorter than the room times the shortest interval, so at most as many
  ticks as the room holds fall between the exit and the swap. This is the
  sequencer's rule for a self-refresh room of one interval and of two.
  The drain and preparation inputs (the switch holding the power state, the
  queues empty and the active copy empty) take any value in any cycle.

The debt proofs do not run the interval counter. Its count and period are cut
to free values, and the harness assumes two bounds on the ticks in their
place. A tick comes at least the shortest interval after the previous one.
When each cycle is weighed by its MR4 code (1 for codes 000 and 001, then 2,
4 and 8, up to 16 for codes 101 to 111), the weights since the previous tick
add up to at least 16 times the shortest interval less one. The second bound
holds because a faster code keeps the part of the interval that has passed
and a slower code lengthens the rest. The tick proofs (``refresh_tick``,
``refresh_tick_limit2`` and ``refresh_tick_room2``) show both bounds on the
real counter at each debt proof's settings, with invariants that relate the
count to the cycles since the last tick, the weighed count to the weights
added up, and the period to the interval and the code of the cycle before. The MR4 timer and the
activation counters are also cut to free values, because they only decide
when an MR4 read or an RFM is wanted and which banks an ACT may not open. A
cut register can take every value that the real one takes, so the proofs
hold for the refresh manager as built.

``refresh_mr4_jump`` takes PER_BANK and MR4_EN set, a DEBT_LIMIT of at
least 3 as `Refresh`_ requires for these settings, and no switch. Its grant
bound is close to the shortest interval. A REFAB that takes the place of an
urgent REFPB after a faster code can then wait up to 9 cycles for the grant
of its PREA and 9 more for its own, nearly the three shortest intervals that
the rule on W_AB allows. In the other proofs every refresh issues well within
one shortest interval.

``refresh_room2`` takes a self-refresh room of two intervals, as in
``top_switch_debt_limit_pb`` (DEBT_LIMIT 1, with tXSR plus tZQLAT longer than
REF_INTERVAL / 4). Its swap bound is longer than one shortest interval and
shorter than two, so two ticks can fall between the exit and the swap, and
the sequencer enters self-refresh at a debt of at most DEBT_LIMIT - 2. The
harness issues no refresh of the sequencer's own, so at DEBT_LIMIT 1 the debt
reaches the threshold of -1 only through the refresh manager's own pull-in.
The sequencer's own pull-in below zero before self-refresh entry
(`Frequency switch`_) is checked in simulation by that test. No proof covers
a room of three or more intervals.
The cover run, on the real counter at the settings of ``refresh_limit2``,
reaches a debt at a limit above 2, and a switch that enters self-refresh at
a debt of at most DEBT_LIMIT - 2 and finds a higher debt after the exit.

Bucket counts
~~~~~~~~~~~~~

The regulator proofs take any setting word in any cycle and up to two takes
per direction per cycle. They show, unbounded, that a count never exceeds the
burst size in force when it was written, that the debt never passes the bound
of `Regulators`_, that a count moves only by the rate and the take, clamped by
the burst size and the debt bound, and that the tier and the hard limit follow
the whole lines held. ``regulator_small`` runs at four-entry queues and
``regulator_large`` at the large build's depths, both with two channels.

``regulator_stale`` adds the scheduler's pipeline as its environment. A take
reaches the bucket only if the count held a whole line two or three cycles
before (a tier one or two cycles old at the pick, and the issue register),
and never past the hard limit. The proof shows that the debt then stays
within eight lines per direction, and its cover run reaches exactly minus
eight lines, so the figure of `Regulators`_ is the least that holds.

Checkers in the simulator
~~~~~~~~~~~~~~~~~~~~~~~~~

Every top-level test binds all four checkers below, with the other checkers
of ``dv/checkers/``.

.. list-table::
   :header-rows: 1

   * - Property
     - Bound checker
     - Tests that bind it
   * - Timing, power-state and data-slot rules
     - ``chn_timing_formal_chk``
     - ``channel_formal_chk`` and every top-level test
   * - Queue swap loses and duplicates nothing
     - ``chn_cmdq_formal_chk``
     - ``cmdq_formal_chk``, ``channel_formal_chk`` and every top-level test
   * - Refresh debt within its limit, and the tick bounds with the tick
       proofs' invariants at the programmed REF_INTERVAL
     - ``chn_refresh_formal_chk``
     - ``channel_refresh_debt`` and every top-level test
   * - Bucket counts within their burst size
     - ``chn_regulator_formal_chk``
     - ``regulator_formal_chk`` and every top-level test

The timing unit test does not bind the timing checker,
because it issues illegal commands on purpose. Across a swap the timing checker keeps its
history. It checks each rule against the last command of each kind under the
timing set in force and under the set before it, with the parameters of the
set in force at that command, so a command two sets back is not checked.

The blackout watch of the top-level testbench reads one probe inside the
design: four inputs of the sequencer's checker ``chn_switch_chk``, which is
bound into ``chn_switch`` as ``u_switch_chk``. The testbench reads them by
hierarchical name (``u_dut.u_switch.u_switch_chk``). A synthesized netlist has
no such names, so the netlist test measures no blackout, and a switch in it
is an error.

.. list-table::
   :header-rows: 1

   * - Signal
     - Asserted
   * - ``sw_armed``
     - From the cycle of arming, in which admission moves to the shadow
       copies, up to and including the swap cycle
   * - ``sw_swap``
     - In the swap cycle, once per switch
   * - ``sw_done``
     - In the cycle after the swap, in which the sequencer reports the
       switch to the counters
   * - ``sw_blackout``
     - While ``sw_done`` is high, the blackout of the switch as
       CNT_BLACKOUT_MAX takes it

The sequencer's commands reach the DFI one cycle after the cycle in which it
issues them. The watch therefore counts arming and the swap one cycle later,
in the cycle in which the DFI would show a command issued with them.
