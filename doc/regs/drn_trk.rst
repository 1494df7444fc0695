drn_trk registers
=================

The tracking region is region 8 (APB addresses 0x8000 to 0x8FFF). Offsets
below are byte offsets within the region. Every access is answered in the
cycle after the request is first seen, and a write takes effect in that cycle.
A read of an unmapped offset, a write to a read-only register and any access
to a channel status register at or above the build's channel count returns an
error and has no effect. Bits not listed read as 0 and ignore writes.

A gain register holds a mantissa in bits 15:0 and a shift in bits 20:16 and is
applied as ``rnd(x * mantissa, shift)`` (see the unit chapter). Set 0 is used
while a channel's phase lock bit is 0 and set 1 while it is 1. The reset
values give a 20 Hz third-order PLL in set 0 and a 10 Hz one in set 1, a
first-order FLL of about 2.7 Hz in set 0 and no FLL in set 1, and a 4 Hz DLL
in set 0 and a 1 Hz DLL in set 1 (unit chapter, Gains). The set-0 FLL acts
only while a channel pulls in and its FLL gate is on, which needs a C/N0
reading of at most 1 dB below ``WEAK_CN0`` to turn on and one of more than 3
dB below it to turn off (unit chapter, Gains). The FLL discriminator works on
half an integration (0.5 ms), so its noise is high, and any FLL gain in lock
raises the PLL phase jitter above the thermal-noise figure. Registers are read
by the loop processor when it uses them, so a write during an update can take
effect within that update.

.. list-table::
   :header-rows: 1
   :widths: 9 16 10 7 16 42

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - 31:0
     - RO
     - 0xD7A0_0008
     - Region identifier.
   * - 0x004
     - VERSION
     - 31:0
     - RO
     - 0x0001_0002
     - Register map version. It was raised from 0x0001_0001 when the reset
       values of the set-0 loop gains, ``DLL_GAIN``, ``FLL_A0``, ``FILTER``,
       ``PL_THRESH`` and ``PL_CONFIRM`` changed.
   * - 0x010
     - PLL_P0
     - 20:0
     - RW
     - 65,535, shift 0
     - PLL proportional gain, set 0.
   * - 0x014
     - PLL_W0
     - 20:0
     - RW
     - 51,227, shift 6
     - PLL gain into the frequency state, set 0.
   * - 0x018
     - PLL_A0
     - 20:0
     - RW
     - 37,992, shift 11
     - PLL gain into the rate state, set 0.
   * - 0x01C
     - FLL_W0
     - 20:0
     - RW
     - 47,791, shift 1
     - FLL gain into the frequency state, set 0.
   * - 0x020
     - FLL_A0
     - 20:0
     - RW
     - 0, shift 0
     - FLL gain into the rate state, set 0.
   * - 0x030
     - PLL_P1
     - 20:0
     - RW
     - 34,251, shift 0
     - PLL proportional gain, set 1.
   * - 0x034
     - PLL_W1
     - 20:0
     - RW
     - 51,227, shift 8
     - PLL gain into the frequency state, set 1.
   * - 0x038
     - PLL_A1
     - 20:0
     - RW
     - 37,992, shift 14
     - PLL gain into the rate state, set 1.
   * - 0x03C
     - FLL_W1
     - 20:0
     - RW
     - 0, shift 0
     - FLL gain into the frequency state, set 1.
   * - 0x040
     - FLL_A1
     - 20:0
     - RW
     - 0, shift 0
     - FLL gain into the rate state, set 1.
   * - 0x050
     - DLL_GAIN
     - 20:0
     - RW
     - 35,826, shift 22
     - DLL gain, set 0 (4 Hz first-order loop for a 1-chip early-late
       spacing).
   * - 0x054
     - DLL_GAIN1
     - 20:0
     - RW
     - 35,826, shift 24
     - DLL gain, set 1.
   * - 0x058
     - WEAK_CN0
     - 7:0
     - RW
     - 140
     - Weak-signal threshold, units of 0.25 dB-Hz (35 dB-Hz). Below it the
       normalized Costas error is used in phase lock. The pull-in FLL gate
       turns on at 4 below it and off at more than 12 below it.
   * - 0x05C
     - PL_HOLD
     - 15:0
     - RW
     - 8,192
     - Phase lock hold threshold on lp_d / lp_p, units of 2^-16 (0.125).
       While phase lock is declared, an update above it counts up and one
       at or below it counts down.
   * - 0x060
     - FILTER
     - 3:0 CN0_K, 7:4 PL_K, 11:8 FL_K
     - RW
     - 5, 4, 6
     - Filter shifts of the C/N0 averages, the phase lock filters and the
       false-lock filter.
   * - 0x064
     - PL_THRESH
     - 15:0
     - RW
     - 16,384
     - Phase lock declaration threshold on lp_d / lp_p, units of 2^-16
       (0.25).
   * - 0x068
     - PL_CONFIRM
     - 7:0
     - RW
     - 180
     - Updates in a row above PL_THRESH that declare phase lock, and the
       limit of the phase lock counter.
   * - 0x06C
     - CL_THRESH
     - 7:0
     - RW
     - 104
     - Code lock C/N0 threshold, units of 0.25 dB-Hz (26 dB-Hz).
   * - 0x070
     - CL_LIMIT
     - 9:0
     - RW
     - 200
     - Consecutive updates below CL_THRESH that make a loss of lock.
   * - 0x074
     - FL_THRESH
     - 19:0
     - RW
     - 131,072
     - False-lock bias threshold on abs(fl_avg), units of 2^-20 cycle per
       half integration (0.125 cycle, 250 Hz).
   * - 0x078
     - FL_CONFIRM
     - 7:0
     - RW
     - 50
     - Updates of persistent bias before a false-lock step. 0 disables the
       step.
   * - 0x07C
     - MAX_ATTEMPTS
     - 3:0
     - RW
     - 3
     - Re-search attempts after a loss before the channel is released.
   * - 0x080
     - HO_MARGIN
     - 23:0
     - RW
     - 122,760
     - Handover start margin in samples (2 ms).
   * - 0x084
     - HO_SPACING
     - 1:0
     - RW
     - 3
     - Correlator spacing of a channel started by a handover.
   * - 0x088
     - CODE_NOMINAL
     - 31:0
     - RW
     - 715,827,883
     - Code NCO word at zero Doppler (2^32 / 6, 10.23 Mcps).
   * - 0x08C
     - PULL_LIMIT
     - 10:0
     - RW
     - 2,000
     - Updates after a start by which a channel that has not yet declared
       phase lock has lost lock. The bound in force is the larger of this
       value and 2^(``PL_K`` + 1) + ``PL_CONFIRM`` (255 for the first term
       when ``PL_K`` is 7 or more), the earliest declaration. The register
       reads back the value written. 0 turns the bound off.
   * - 0x090
     - IF0
     - 31:0
     - RW
     - 0
     - Carrier NCO word of the intermediate frequency of input 0.
   * - 0x094
     - IF1
     - 31:0
     - RW
     - 0
     - Same, input 1.
   * - 0x098
     - IF2
     - 31:0
     - RW
     - 0
     - Same, input 2.
   * - 0x0A0
     - STALE_DUMPS
     - 31:0
     - RO, write clears
     - 0
     - Dumps dropped for an inactive channel or an old generation.
   * - 0x0A4
     - HO_DISCARDED
     - 31:0
     - RO, write clears
     - 0
     - Handover records discarded for a channel number out of range, an
       old generation, or a status other than found on an active channel.
   * - 0x0A8
     - HO_TOO_OLD
     - 31:0
     - RO, write clears
     - 0
     - Found handover records discarded because the capture was too old
       or later than the sample count.
   * - 0x0AC
     - LOSSES
     - 31:0
     - RO, write clears
     - 0
     - Losses of lock, including failed handover starts.
   * - 0x0B0
     - RELEASES
     - 31:0
     - RO, write clears
     - 0
     - Channels released after the last re-search attempt.
   * - 0x0B4
     - SLIPS
     - 31:0
     - RO, write clears
     - 0
     - Half-cycle slips applied.
   * - 0x400 + 4c
     - CHAN_STATUS[c]
     - see below
     - RO
     - 0
     - Status of channel c.

Counters saturate at 0xFFFF_FFFF. A write of any value to a counter clears
it. If the counter is incremented in the same cycle, the clear wins.

The unit chapter gives the order of channel commands, handovers and dumps
that meet on one channel (Outcomes when requests meet). A stop runs before a
waiting start, a host start before a handover of the same channel, which is
then stale, and a command before a dump of the same channel.

The fields of CHAN_STATUS are these.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - GEN
     - Current generation.
   * - 8
     - ACTIVE
     - Channel running.
   * - 9
     - CODE_LOCK
     - Code lock bit.
   * - 10
     - PHASE_LOCK
     - Phase lock bit.
   * - 11
     - SENSE
     - Carrier sense bit (odd number of half-cycle slips).
   * - 15:12
     - ATTEMPTS
     - Re-search attempts since the last phase lock or host start.
   * - 23:16
     - CN0
     - Latest C/N0, units of 0.25 dB-Hz.
   * - 24
     - RESEARCH
     - Re-search request waiting to be sent.
   * - 25
     - LOSS
     - Loss of lock waiting to be handled.
   * - 27:26
     - OUTCOME
     - Outcome of the last re-search since the last start: 0 found (or
       none), 1 not found, 2 rejected, 3 aborted (``drn_ho_status_e``).
   * - 28
     - RELEASED
     - Channel released, with no re-search attempt left or after a
       rejected re-search. Cleared by a start of the channel.
   * - 29
     - OUTSTANDING
     - Re-search request of the current generation accepted by
       ``drn_acq`` and its record not yet taken.
