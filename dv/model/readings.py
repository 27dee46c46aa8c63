# ==============================================================================
# readings.py : settled readings of the specification
# ==============================================================================
"""Readings of the interface specification that its text leaves open.

Each reading is one constant, so that a change of the specification changes
one line. The section named in each comment is the one that leaves it open.
"""

# Model(range_unit=False) leaves out the bottom detector and range unit, for
# comparison with the block before they were built. Its nav beats are taken
# and dropped: no shot is matched and no record is flagged NAV_STALE.
NAV_STALE_WHILE_UNBUILT = False

# Section 8.4: a shot is in flight from the cycle after its trigger to its
# record slot T, inclusive. STATUS.IDLE and the disabled-idle commit use it.
IN_FLIGHT_AFTER_SLOT = 0

# Section 8.4: a commit written while disabled and idle completes "within a
# few cycles". The model completes it in the first idle cycle and treats the
# next IDLE_COMMIT_MARGIN cycles as unknown: an operation or an enable that
# depends on the outcome inside that span is reported as a race.
IDLE_COMMIT_MARGIN = 16

# Sections 8.2 and 8.4: STATUS.IDLE shows that no shot is in flight, whatever
# ENABLE holds. The disabled-idle commit needs ENABLE low as well. The plan's
# review wording ("disabled and idle") reads IDLE this way.
IDLE_NEEDS_DISABLED = False

# Section 8.2: STATUS.IDLE is not checked within this many cycles of a change
# of ENABLE, a trigger or a record slot.
IDLE_MARGIN = 16

# Sections 8.1 and 8.4: a COMMIT while busy is ignored and sets COMMIT_ERR,
# but the write to CTRL is not refused, so it answers OKAY and its ENABLE and
# CLEAR_COUNTERS bits take effect.
COMMIT_WHILE_BUSY_RESP = 0

# Section 8.2: offsets inside 0x100 to 0x2DC that the map does not list, and
# WEIGHT[c] for c at or above CHANNELS, are unmapped.
GAPS_UNMAPPED = True

# Section 3 and verification plan 2.4: a record lost in the output queue at a
# reset is listed in expect.txt with a third word, so that the testbench can
# see it held and then gone. Records dropped at a full queue are not listed.
LOST_AT_RESET_MARK = "lost"

# Without the range unit the decay-table window answers SLVERR to reads and
# writes, and the read data is not checked.
DECAY_READ_DATA_CHECKED = False

# Section 8.4: a setting write is refused when the commit is still waiting for
# step 1 in the cycle of its handshake (its issue cycle). The generator keeps
# setting writes at least RACE_MARGIN cycles away from step 1.
RACE_MARGIN = 2

# Section 4.2: the sample before the first sample of a window at cycle 0 lies
# before the first working cycle and is taken as 0.
T0_BEFORE_START = 0

# Sections 5.1 and 5.4: with N = 1 the one record of a sequence is taken as a
# single-shot record, so a deferred shot contributes to its own sum and uses
# its placed delay and its own fraction. Only the accumulator path uses it.
N1_IS_SINGLE_SHOT = True

# Section 5.1: shot k = 0 writes its samples, and a deferred shot adds zero. A
# deferred first shot of a sequence with N > 1 writes zeros, so the sum holds
# only the later shots that were not deferred. Its clip marks, noise and T0
# fraction are left out like those of any deferred shot.
DEFERRED_FIRST_WRITES_ZERO = True
