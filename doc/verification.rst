==========================================================
Sliders-LRP Waveform and Ranging Processor: Verification
==========================================================

1 Approach
==========

The block is verified at the top level against one transaction-level
reference model. The model (``dv/model``) is written in Python from the
interface specification and computes bit-exact records and counter values
from the cycle-by-cycle port stimulus. A case generator runs the model on
seeded scenarios and writes each case as a folder of hex and text files under
``dv/tests/cases``. The SystemVerilog testbench (``dv/tb``) drives a case
into ``slr_top``, applies back-pressure on the record port, and compares
every record, its slot and the final counters with the model's. Accuracy
targets are measured against the float64 truth of the waveform generator.

The testbench runs in the simulator and in Verilator, from a random initial
state, with every bound checker's assertions enabled.

2 Case Files
============

Cycle 0 is the first cycle in which the ports work after the initial reset
(interface specification, section 3). Every cycle number below counts from
it. Each generated file opens with a comment line naming its generator
(``#`` in text files, ``//`` in ``stim.hex``), and such lines are skipped. A
case folder holds the files given in the following table.

============== ==============================================================
File           Content
============== ==============================================================
case.txt       Settings of the run, one ``key value`` pair per line
stim.hex       Sample bus, triggers and T0 stream per cycle (memory image)
axil.txt       Register operations in issue order
expect.txt     Expected records in queue order
nav.txt        Nav beats with their expected handshake cycles, when the case
               has any
truth.txt      Float64 truth per shot, for accuracy cases only
============== ==============================================================

2.1 case.txt
------------

The keys are listed in the following table. Numbers are decimal unless
marked hex.

=================== ==========================================================
Key                 Meaning
=================== ==========================================================
build               ``large`` or ``small``
cycles              Number of cycles to run from cycle 0
tod_base            ``tod_time`` in cycle 0 (hex), incremented every cycle
idle                ADC value driven on cycles without a ``stim.hex`` word
tready_random       Percentage of cycles with ``m_rec_tready`` low, and a seed
stall               Two cycle numbers: ``m_rec_tready`` is low from the first
                    to the second, inclusive (may repeat)
reset               A cycle number and a length: ``rst_n`` is low in that many
                    cycles from that cycle (may repeat)
=================== ==========================================================

A case with ``tready_random`` keeps its random back-pressure light enough
that the output queue never fills, so the model's drops depend on the
``stall`` windows only.

2.2 stim.hex
------------

``stim.hex`` is read with ``$readmemh`` into a memory indexed by cycle. Each
word is the concatenation, most significant first, of ``adc_trigger``,
``adc_valid``, ``t0_valid``, ``t0_data`` and ``adc_data``, with the arrays
packed as at the ports (sample *i* of channel *c* in bits 48\ *c* + 12\ *i*
+ 11 down to 48\ *c* + 12\ *i*). ``@`` lines set the address. A cycle
without a word drives ``adc_trigger`` 0, ``adc_valid`` all 1, ``t0_valid`` 1,
``t0_data`` 0 and every ADC sample at the ``idle`` value.

2.3 axil.txt
------------

Each line is one operation, with hex fields, the cycle included. The testbench issues each
operation in the cycle given, with AW and W together, and waits for its
response before the next one. A register write issued in cycle *x* takes
effect in cycle *x* + 1. The generator leaves at least 2 cycles between
register operations and 32 cycles after a table access.

========================================= ====================================
Line                                      Operation
========================================= ====================================
``CYCLE W ADDR DATA STRB RESP``           Write, expected response (0 or 2)
``CYCLE R ADDR DATA MASK RESP``           Read, expected data under the mask
========================================= ====================================

2.4 expect.txt
--------------

Each line is ``DUE RECORD``: the cycle *T* in which the record is due
(interface specification, section 4.5) in decimal, and the 256-bit record in
64 hex digits. Dropped records are not listed. A record that enters the
queue but is lost there at a reset carries a third word, ``lost``, and is
never transferred.

2.5 nav.txt
-----------

Each line is one nav beat, ``FIRST DATA TAKEN``: the first cycle in which
the beat is offered in decimal, the 64-bit ``s_nav_tdata`` in 16 hex digits,
and the cycle of the handshake that the model expects in decimal. Beats are
listed in the order they are sent. The testbench drives ``s_nav_tvalid`` high
with the beat's data from cycle ``FIRST`` on, or from the cycle after the
previous beat's handshake when that is later, and holds both until
``s_nav_tready`` is high. A handshake in any cycle other than ``TAKEN`` fails
the run, as does a beat still waiting at the end of the case. While
``rst_n`` is low no beat is offered.

The generator takes each beat's tag from the sequence number of a counted
trigger, as the navigation computer does from ``shot_seq_number``
(interface specification, section 2.2). A case without nav.txt offers no
beats, so each of its records is flagged NAV_STALE.

3 Test Plan
===========

The tests and the requirement or review finding each covers are listed in
the README and in ``dv/tests/testlist.txt``.
