Sakaraha-ECC verification
=========================

The block has one transaction-level reference model (``dv/model``), written from the
specification, that predicts every R beat, B response, counter, capture, alarm and interrupt. The
top-level testbench (``dv/tb``) drives the four AXI ports, the APB bus, the Q-channels and the
strap through module-based bus-functional models with tasks, and checks every response against the
model. Behavioral SRAM models flip stored bits behind the design's back. Bound checkers
(``dv/checkers``) hold the concurrent assertions of every unit and the covergroups. The codec,
the crossbar with its windows and the RMW engine also have benches of their own.

Reference model
---------------

The model watches the AXI ports and the APB bus. A monitor bound into the injection unit, the
crossbar and the RMW engine (``dv/model/sk_model_mon.sv``) also gives it, cycle by cycle, the
accesses accepted at the banks (bank, requester, row, and for the RMW engine and the scrubber
whether it writes, with the repair and exit-pass marks of the tag), the port reads in the bank
output registers and every word that the RMW intake takes, with its source (a port's partial
write, a patrol write-back, a stored fault or a repair). The specification leaves the
order and cycle of these accesses free, so the model uses them only to place its own predictions.
Every observed port access must match a beat or a full write word that the model holds for that
port, and the taken stored fault must carry the model's word and mask. The netlist runs leave the
monitor out, and a test there that arms the injection unit for a port access fails. Without the
monitor no repair hand-off or install can be placed either, so ``nl_repair``, which predicts its
repairs from the specification at the ports, turns the model's repair prediction off with
``repair_unpredicted`` for the whole run.

The injection trigger is evaluated once a cycle on that cycle's accesses, where the interface
specification places the match (Error injection, Targets and triggers): stored and address faults
on the port accesses accepted at the banks, read-return faults on the port reads in the bank output
registers, with only the lowest bank or lane counted. A firing with ``LFSR`` set starts a draw in
the next cycle, which hides the matches until it ends, so a burst matching on every beat with one
drawn position fires on every second beat. A stored fault hides the matches from its firing until
the cycle after the engine takes it. A taken fault stays open to the reads accepted at the bank
up to two cycles after the take, since those come before the engine's read, and is then resolved
into the word's states.

Repeat-address detection and the first and last captures need the order in which events and writes
reach the error log. The model takes them in the order of their cycles, a write first in a tie and
the events of one cycle by decoder lane. A write's cycle is its bank accept. An event's cycle is
the one in which the lane's full output holds the decode, 13 cycles after the read's bank accept
(the lane input register is loaded 3 cycles after the accept, the copies' decision registers
``DEC_LAT`` = 8 cycles later and the comparison register one cycle after them). The
microarchitecture gives the decode as no earlier than the accept plus 12, counting the cycle in
which the comparison register is loaded, so 13 is the model's reading, and
``write_event_same_cycle`` sweeps a write over that cycle. Items wait until no read already
accepted at a bank can still bring an earlier one. The reads and writes of a partial write, and of
a stored fault, are timed by the RMW engine's accesses of the word while nothing else may use the
engine on it. An exit scrub pass works on a bank that serves nothing else, so its decode of a row
is taken 13 cycles after the scrubber's first access of the row and its write-back, if any, in the
cycle of the second. A placed patrol's reads and write-backs have their cycles as well (see
Patrol placed at its accesses). Other items (the patrol's write-backs where it is not placed,
partial writes of several ports in flight on one word, a stored fault meeting a partial write)
are known only to lie between their port handshake and the cycle the model learns of them. An
event at an address where such an item
may have met another in either order ends the model's hard-fault prediction for the rest of the
test, and the error log's bound checker then checks the hard-fault registers alone. A hard fault
decoded in cycle D is counted in D + 3 and entered in the list in D + 4, the microarchitecture's
cycles, so a write of ``HARD_COUNT``, ``HARD_CLEAR`` or ``STATUS.HARD_FAULT`` in cycle T keeps the
hard faults counted or entered in T or later. Every test ends
with a line that gives the events checked against the list, the hard faults among them and the
events given up, and says so when none was checked.

The event of a partial write's engine read is counted, and sets its ``STATUS`` bit, in its decode
cycle when the model has placed that read as above, so an interrupt that the event raises before
the B is checked. Where the read is not placed, the model learns the event at the B, and the
interrupt pin is not checked while such a write that may meet an error is in flight. A port
read's event is learned at its R beat, so while a port read decoded three or more cycles earlier
has not returned its beat, and ``IRQ_ENABLE`` holds ``CE_THRESH``, ``UE``, ``HARD_FAULT`` or
``OVERFLOW``, the pin is not checked either. Every test prints how many engine reads were placed
and how many events with an error possible were taken at the B.

Patrol placed at its accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where the monitor is present and ``REPAIR_CTRL.AUTO`` is 1 when the patrol is turned on, or the
run has ``+PATROL_PLACED``, the model follows the patrol access by access until the test settles
it and its reads and write-backs have ended. Every engine access of a word belongs to the intake
take of that word before it, since the lock keeps a word with one entry at a time, so the
write-back's accesses are told from a partial write's, a stored fault's and a repair's by the
take's source. A patrol read takes the word's states at its bank accept, those that hold exactly
the writes accepted at the bank before it (a full write by its bank accept, a partial write by
the engine's write or its B). At the scrub lane's input, where the decoder comparison's flag is
known, a read that is not flagged books its event for its decode cycle, 13 cycles after the
accept, and a corrected, uncorrectable or address-error read calls for one write-back. The intake
must take exactly the write-backs called for. The write-back's read takes the states at its own
bank accept and decides the write: none for a clean or poison word, the corrected word, or
poison over the raw data. A first flagged read is repeated and a second ends the write-back with
no write. The write enters the word's states in its cycle, sets the rewritten flag, and leaves
the states before it to the port reads accepted before it, as an install does. The patrol's
events thus reach the counters, the captures, the repeat list and the repair requests in their
cycles, and the write-backs need no image states. Register reads of the counters, captures and
``STATUS`` are checked except within six cycles of a placed event's decode, and ``SCRUB_LATE``
is not predicted. A patrol read or write-back read whose states differ in their event or write
ends the predictions of the counters, the list and, with ``AUTO`` on, the repairs, as a read
that matches several states does. Every test with a placed patrol prints its patrol reads, the
write-backs taken (and those taken with a partial write of the word in flight), written, the
events placed, the flagged reads and the reads of several possible states.

Spare-row repair
~~~~~~~~~~~~~~~~

For every word it has seen, the model keeps the word as reads see it and, while the row has a
valid remap entry, the macro row beside it. A write of a remapped row writes both, a stuck macro
bit stays in the macro copy only, and a read through an address fault or after a lost entry gets
the macro row. A spare that serves no row keeps its own content, which after reset is poison of
fold {0, bank}. A spare read for a row whose word it does not hold is decoded as the outcome table
gives it, and a read of it that returns OKAY fails the test.

The crossbar monitor gives the engine's accesses with their tags, so the model sees the copy read
and the install write of every repair. In the install cycle it keeps the states of the word that
hold exactly the writes accepted at the bank before the copy read (a full write by its bank
accept, a partial write by the engine's write or its B), turns each into the copy's result (the
word as read, the corrected word, or poison over the raw data), installs the entry and applies the
writes still in flight after it. A partial write whose read-modify-write has not yet read the word
takes its read's event from the states after the install. A port read accepted at the bank before
the install write is checked against the states before it, which the model keeps, without pruning
the word's states, until every such read has returned. A read accepted after the install is
checked against the states after it. The copy read's
event enters the error log in its decode cycle with the engine as source and no part in
repeat-address detection, and the install write sets the rewritten flag in its own cycle. A
monitor on the engine's repair intake gives the hand-off, which must take the oldest pending repair
of its bank and, while the test knows which banks run, no repair younger than one of a running
bank.

The repair unit's bookkeeping (the request holders, the checks of requests, the record of spares,
the pending set, the repair in flight, the results, ``REPAIR_DROPPED``, the list marks and
``STATUS.REPAIR_REFUSED``) is kept as steps with cycles and stepped one cycle at a time once no
earlier step can still come. A hard fault of a read accepted at its bank in cycle A meets its
lane's holder in A + 15, with ``AUTO`` and the injection lock of that cycle, and a command written
in access cycle P meets the command holder in P. In each cycle the model picks one held request,
the command first and otherwise the lanes round robin after the lane picked last, and checks it two
cycles later. In one cycle the retirement is taken first and the check next, and the check sees
neither that retirement nor that cycle's hand-off. A hard fault for the address that its holder
holds merges and adds its mark, also to a request picked in that cycle, one for another address is held when the holder is empty or picked
in that cycle, and any other is dropped and counted from the next cycle. These are the cycles of
the specification, so the order of a command and an automatic request for one address, and of two
requests for the last spare of a bank, is predicted exactly. An exit pass's decodes are placed as
above, so ``repair_pick_lanes`` also puts the scrubber's lane, by the exit-pass read of a primed
word, in one cycle with the hard faults of every port and the engine and a command. A placed
patrol read's decode is placed too, and ``repair_pick_bound`` puts the scrubber's lane in its
window by a patrol read.

A read carries the served-by-spare mark when its word had a valid remap entry in the cycle of its
bank accept. The model takes the entry's history from the installs, which serve reads from the
cycle after the install write, and from the testbench's upsets of entries, whose cycle it knows to
two cycles either way. A request for an installed address is refused with code 5 when it is a
command or carries the mark, and otherwise merges without a result and marks the list entry as
code 5 does. A read accepted before an upset that changes its word's entry is checked against the states before
the upset, as a read before an install is. The model keeps the states before every such change of
a word (an install, an upset, a placed write-back) while a read accepted before it is out, so a
read meets the states before the first change after its bank accept. For each bank the model also keeps the cycles in which a
request of the bank is work, from the cycle in which it is held through the cycle of its check or,
if accepted, of its retirement. The retention tests compare them with QACTIVE and the deny test in
every cycle.

A read of a repair register is checked once every step of its window has been taken, against
every value the register held from 3 cycles before the read's setup cycle (6 for ``REMAP`` and
``STATUS``, whose entry copy and parity bit may lag) to 1 cycle after it (3 for
``REPAIR_STATUS``). ``BUSY`` must read 1 while a request is held, picked and not yet checked,
pending or in flight, and after a command until its result, and must read 0 otherwise.
The ``REPAIRED`` and ``REFUSED`` marks of ``HARD_ADDR`` are checked where the list is settled and
no repair step is outstanding, and an entry made within a cycle of a result may carry either mark.

The model gives up the repair state for the rest of a test, or
until a reset, where an automatic
request may have come from a hard fault that it cannot place: an event whose repeat-address check
it gave up, a hard fault of an event at an unknown cycle (a read of a patrol that is not placed,
or an exit-pass read without the monitor), a patrol that is not placed running while ``AUTO`` is
1 and the injection unit is locked (``AUTO`` set after the patrol was turned on), or ``AUTO`` or
the lock changing within two cycles of a hard fault. It also gives up at a hard fault of a read within two cycles of
an upset of its word's remap entry. It counts each such case. Every test prints the requests
picked and checked, the hard faults merged and dropped at their holders (and how many merged in
their request's pick cycle), the repairs installed, the repair register reads checked and not
checked and the times the repair state was given up, and the repair unit's bound checker covers
what the model gave up. The data and outcome of every read stay predicted, since installs are seen
at the banks, and so do ``REMAP`` and ``REMAP_PARITY``. The model also leaves out the macro copy of
a remapped row after an address fault on its write (an entry lost there afterwards makes the
counters unpredictable), an install into a spare whose row a lower entry already holds, and the
copy read of a word of several possible states with different outcomes, after which the counters
and captures are not predicted, as after a read that matches such states.

Testbench
---------

The model, the shared test steps and the tests are classes, so that Verilator compiles their
methods as functions and does not inline them into one process. A test file
``dv/tests/sk_tests_NAME.svh`` holds its tests in the class ``sk_tests_NAME`` with a dispatch task
``t_dispatch_NAME``. Make writes the includes and the dispatch of the files of a build into
``sk_tb_group.svh`` in the build folder. A simulator-of-record run compiles every file. A Verilator
build holds one configuration and one test group, as ``dv/tb/groups.list`` names them, and a file
not named there is in the group ``all``. Tests are listed with their build, seed and plusargs in
``dv/tb/tests.list``, and the long runs in ``dv/tb/tests_long.list``.

The APB bus-functional model waits for PREADY for up to 64 access cycles and fails the access
past that. It reports the wait states of the last access, which the tests read as
``apb_q_waits``, and asserts the wait rule of the interface specification (Reset) from its own
copy of the reset release, so that it also holds in the netlist runs, which leave the bound
checkers out.

The repair steps of ``dv/tb/sk_tb_tasks.svh`` are ``repair_auto``, ``repair_cmd`` (a write of
``REPAIR_CMD``), ``repair_wait_idle`` (``REPAIR_STATUS`` polled until ``BUSY`` reads 0),
``repair_expect``, ``remap_expect``, ``spares_expect`` and ``repair_regs``, which reads every
repair register for the model to check. ``stick_bit(w, col)`` makes physical column col of word
w's macro row hold the opposite of its present value: the testbench puts the bit back just
after the falling edge that follows any write that changed it, before the next access can sample
the row, until ``unstick_all``. ``remap_flip(bank, spare, field)`` deposits a flipped valid bit (field
``REMAP_VALID``) or row bit into a remap entry at a falling edge, with its parity unchanged, as an
upset would. Each step also tells the model. The spare words are flops without a backdoor, so
the tests see them only through reads of remapped rows, and put errors into them with stored
faults of the injection unit.

The tests of the request holders place accesses in given cycles from latencies that they measure
on the idle block after reset. ``watch_word`` makes the model keep every bank access of a word with
its requester, direction and repair mark, beside the access cycle of every command and every hard
fault with its lane, cycle and mark, so that a test can confirm that its accesses met their cycles,
and a run whose accesses miss them fails. The model also keeps every pick with its cycle, lane
and fold address (``sr_pick_log``). ``repair_work`` gives the repair work of a bank in a cycle
once the model has stepped past it. ``write_run`` of the APB master writes registers back to back,
two cycles apart.

``chirp_regs`` checks the chirp registers against the register map: their reset values, every
PSTRB pattern of ``SCRUB_ALIGN``, ``ALIGN`` written only with PSTRB[0], refused unprivileged writes,
the lock on ``SCRUB_CTRL`` and ``SCRUB_ALIGN``, the window bit of ``SCRUB_POS`` after a guard of 4
cycles, in a ramp and after ``WINDOW`` cycles, and ``CHIRP_COUNT`` over two ramps. A patrol at a
lag limit of 1 with ``chirp_ramp`` held high makes forced reads, and ``SCRUB_FORCED`` then keeps
its count through a write without strobes and an unprivileged one and clears under the lock.

``repair_patrol`` (small build, and ``repair_patrol_b4`` and ``repair_patrol_b32``) runs four
rounds of random traffic of every port with the patrol and automatic repair on, so the patrol is
placed. Each round first takes every spare of one bank by commands and plants a stuck data bit in
one word of each port in the round's two low rows: the words of the even ports in the full bank,
whose requests are refused with code 7 so that their errors stay, and those of the odd ports in
other banks. Each port reads every stuck word and writes its own whole or in part, a fifth of its
bursts being partial writes of it, among random bursts in its own region above the low rows, and
commands come at random times. The traffic restarts the patrol at word 0 every 16 x ``BANKS`` +
200 cycles, so the patrol reads the low rows again and again and its write-backs meet the ports'
partial writes at the engine. Each round also primes a word for a partial write and one for the
patrol, whose next reads are hard faults of the engine's and the scrubber's lanes.
``IRQ_ENABLE`` holds every bit but ``SCRUB_LATE``, with ``IRQ_SPACING`` 16, and ``STATUS`` is
cleared after each round. The test fails if the model gave up the repair state, the hard-fault
list or the counters and captures, left a repair register read unchecked, saw no hard fault on a
lane, or never checked ``irq`` high.

In the simulator of record (seeds 315, 316 and 317) the small, four-bank and 32-bank runs placed
2,297, 1,834 and 2,649 patrol reads and took 40, 44 and 32 write-backs, of which 10, 24 and 3 met
a partial write of the word in flight. The model checked 230, 201 and 175 requests and 179, 169
and 121 hard faults, every lane having some in each run, and gave up nothing. The Verilator runs
of the same seeds make other traffic and passed too, with 33, 72 and 29 write-backs, of which 12,
22 and 9 met a partial write. With ``+PATROL_PLACED`` added to every run, 144 tests of the patrol,
exit-pass, poison, random, decoder comparison, repair, intake and coverage lists passed in the
simulator of record, flagged patrol reads and write-back reads among them (4,164 in
``dec_permanent``). A read of several possible states ended the prediction of the counters in
``scrub_wb_race`` and its sweep builds (partial writes of two ports on one word),
``inj_race_patrol`` (a stored fault) and ``repair_race_ports``, as it does without the placed
patrol. Those runs are not part of the suite, and were not made in Verilator.

Decoder copy faults
~~~~~~~~~~~~~~~~~~~

The tests of the decoder comparison force nets of one decoder copy (``u_dec`` or ``u_chk`` of a
lane) from the testbench (``dv/tb/sk_tb_dec_force.svh``), and tell the model which accesses the
comparison will flag. A held net stays forced for a whole step: the input valid, the fast valid or
the slow valid of a copy, at either level. A marked net is forced for the lane's next access only,
from the falling edge in the cycle of the copy's output to the next falling edge, so that the
comparison samples it at exactly one rising edge. The fast valid and fast data are marked on clean
words, and the slow valid, outcome, data, error count, error positions and syndrome on corrected
words, which then differ between the copies in that one field. The testbench also counts the OKAY
and SLVERR B responses and the flagged R beats of every port, so that the tests check these
against the specification beside the model.

.. list-table:: Decoder comparison tests
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked beside the model
   * - ``dec_transient``
     - each marked net of each copy on the first read of a partial write
     - B OKAY, the word written, a later read OKAY, ``DEC_COUNT`` and both captures
   * - ``dec_permanent``
     - the checker's input valid held low in each lane in turn: port reads, partial writes, a
       stored fault, a repair, a full patrol pass and an exit scrub pass
     - flagged beats, SLVERR B and poison read after it, repair code 9 with the spare free, and
       every macro row unchanged but for the words that the step wrote
   * - ``dec_valid_hold``
     - the fast or slow valid of either copy held low or high in every lane under traffic of every
       port with clean and corrected words and full and partial writes
     - no hang, and every beat and B by the model
   * - ``dec_sources``
     - every marked net of either copy on a port read, a partial write, a patrol write-back, a
       stored fault, a repair copy read, a patrol read and an exit-pass read
     - ``DEC_COUNT``, the last capture's source, reading and point
   * - ``dec_selftest``
     - self-test faults (``INJ_CTRL.KIND`` 3) on every source, on clean and corrected words, with a
       fold bit, with a mask that cancels the word's error and with empty masks
     - flagged or not, the captures with source bit 3, ``INJ_LAST`` and the read-back of
       ``ENGINE`` and ``SCRUB``
   * - ``random_dec`` and ``random_dec_BUILD``
     - random bursts of every port with partial writes and stored errors, the patrol on, and
       self-test, read-return and stored-fault campaigns one after another with random ports,
       engine and scrub bits, matches, counts and masks (address faults are left out, since
       their victim words take other ports' writes in flight, whose order the model does not
       know)
     - every beat, B and register by the model, in every build

Chirp timing
~~~~~~~~~~~~

The chirp bus-functional model (``dv/bfm/sk_chirp_bfm.sv``) drives ``chirp_ramp`` from its own time
base in simulation time, never from the clock. It holds a level (``set_level``), runs ramps and gaps
of given lengths with a uniform jitter from its own seeded generator (``start`` and ``stop``), and
makes single pulses of any width (``pulse``). An edge that would fall on a rising clock edge is moved
one time unit later unless the test sets ``on_clock_edge``. The model keeps every edge it drove
with its time and level, and counts the rises.

The reference model takes the input from that edge list, not from the net, and passes it through
three flops of its own from the first rising edge after the block leaves reset. An edge on a rising
clock edge may be sampled either way, so the model then follows both histories, merges them when
they meet again and drops the one that a register read contradicts. From the synchronized level and
the configuration outputs of each cycle (a write acts from the cycle after its access cycle) it
keeps the guard and open counts, the spent flag, the window register and ``CHIRP_COUNT``, and checks
every read of ``CHIRP_COUNT`` and of ``SCRUB_POS`` bit 30 exactly, against the value of the read's
setup cycle. ``SCRUB_FORCED`` needs the cycles of the patrol's reads, which the specification leaves
free, so the model takes the patrol reads (the scrubber's reads with tag 0) from the crossbar
monitor and keeps the count as a range. A read accepted with alignment on and the window closed is counted when the window stayed
closed from the scrubber's previous access, where its choice was made, and not counted when it
stayed open. Otherwise it may be either. A read of the register narrows the range to its value.
While the testbench states that the banks serve and the write-back queue has room, every
``SCRUB_LAST`` read is checked against ``SCRUB_PERIOD x (BANKS x ROWS + K)``, and ``SCRUB_LATE`` must
stay clear.

.. list-table:: Chirp tests (small build)
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked beside the model
   * - ``chirp_count``
     - jittered ramps and gaps of 4 cycles and more at five settings of ``GUARD`` and ``WINDOW``,
       window and count read back to back
     - ``CHIRP_COUNT`` equals the rises driven
   * - ``chirp_guard_rise``
     - gaps of 1 cycle to 3 x ``GUARD``, each read over with six start offsets
     - no open read in a gap of ``GUARD`` + 1 cycles or less, an open read in longer gaps
   * - ``chirp_short_pulse``
     - pulses of 0.2 to 6 cycles at ten phases of the clock, the first phase on the clock edge
     - a pulse counts at most once, and always from 4 cycles on
   * - ``chirp_window_phases``
     - ``ALIGN``, ``GUARD`` and ``WINDOW`` written in a ramp, the guard, an open window and after a
       close on ``WINDOW``, then random writes under jittered ramps with the patrol on
     - ``SCRUB_FORCED`` cleared by a write
   * - ``chirp_lock``
     - privilege, byte strobes, ``CFG_LOCK`` and a block reset
     - the refused writes leave the window running
   * - ``chirp_cfg_mismatch``
     - a bit of the second copy of ``ALIGN``, ``GUARD`` and ``WINDOW`` in turn flipped under ramps,
       then put back
     - ``alarm_cfg`` within 4 cycles and ``CFG_MISMATCH`` until cleared with equal copies, the
       registers and the window from the first copy
   * - ``chirp_retain_gap``, ``chirp_retain_ramp``
     - retention of the bank of the patrol's next word at 16 offsets from the visit, window open
       or shut (``SCRUB_BACKLOG`` 1), fill on exit
     - accepted, QACTIVE low, no patrol read at the retained bank, the pass completes,
       ``SCRUB_FORCED`` zero in the gap and not in the ramp
   * - ``chirp_patrol_toggle``
     - patrol off and on, and ``SCRUB_PERIOD`` changed mid-pass, under jittered ramps
     - restart at word 0, the new period from the next pass, both passes within their bound
   * - ``chirp_stuck_low``, ``chirp_stuck_high``, ``chirp_guard_long``, ``chirp_window_short``,
       ``chirp_lag_default``, ``chirp_lag_tenth``
     - port load over the cube at ``SCRUB_PERIOD`` 8, with the input stuck low or high from reset,
       a guard longer than the gaps, frames with a long gap and a short ``WINDOW``, and K of
       ``BANKS x ROWS / 32`` and ``BANKS x ROWS / 10`` under 75 % ramps
     - every pass within 110 % of its interval and within its bound, ``SCRUB_LATE`` clear, with
       the window shut a first pass of at least ``SCRUB_PERIOD x (BANKS x ROWS + K - 2) + 2`` cycles
       and every read counted in ``SCRUB_FORCED``, with the window open none

The bound tests check one pass in the test list, and more with ``+PASSES=n``. They take about 10
to 30 seconds each in either simulator at the small build.

Simulators
----------

The simulator of record runs every top-level test. Verilator runs the same testbench, because it
measures line and branch coverage. ``make test-top-verilator`` runs in Verilator every test of the
full and small builds (``TB_VL_WHOLE``) and the random, repair random, patrol repair and decoder
random tests of each sweep build, 199 tests from seven builds, and ``make coverage`` runs the same
list with coverage on. CI sets
``TB_VL_BUILDS`` empty, so it runs no Verilator top-level test. A Verilator build holds one
configuration and one test group, as ``dv/tb/area.mk`` describes, and is compiled at ``-O1``
(``TB_VL_OPT``), since the compiler takes several times longer at its usual ``-Os``.
``VL_COVERAGE=1`` builds with line and user coverage and writes the data of each run to
``build/tb/coverage``.

The last run of ``make -k -j3 JOBS=2 test-top-verilator`` on the present tree gave the figures
below. Make builds each configuration when the list first reaches one of its tests and runs the
tests one at a time, so the builds and runs follow one another. The shared 8-core build machine
ran other jobs beside it at a load average of 3 to 73, so the times are upper bounds.

.. list-table::
   :header-rows: 1

   * - Build
     - Build time
     - Tests
     - Passed
     - Run time of the tests
   * - full
     - 1,120 s
     - 11
     - 11
     - 240 s
   * - small
     - 380 s
     - 126
     - 126
     - 3,625 s
   * - w128
     - 316 s
     - 2
     - 2
     - 57 s
   * - t3
     - 401 s
     - 2
     - 2
     - 61 s
   * - b4
     - 323 s
     - 2
     - 2
     - 40 s
   * - b32
     - 359 s
     - 2
     - 2
     - 69 s
   * - p1
     - 259 s
     - 2
     - 2
     - 18 s
   * - all
     - 3,158 s
     - 147
     - 147
     - 4,110 s

The whole run took 1 hour 57 minutes. The longest tests were patrol_late (1,073 s),
corner_turn_cube_small (524 s), patrol_starve (254 s) and throughput (226 s).

Among the earlier build measurements, a build of the small configuration took 4.5 minutes with four
compile jobs at ``-O0`` (52 s of it in Verilator itself). A single generated file compiles in 1.5
times the ``-O0`` time at ``-O1`` and in 6 to 14 times at ``-Os``. Tests run about ten times faster
at ``-O1`` than at ``-O0`` (random_bp, 16,201 cycles, 18 s against 181 s of processor time).

The cube load at the default build (``make test-cube-long``) runs for about 1.05 million cycles, 32
times as long as at the small build, so its cost per cycle decides whether it finishes. Its
testbench build is not the limit: the default configuration gives 80 MB of C++ against 66 MB for
the small one and needs about a tenth more processor time, and the wall-clock time of either build
follows the machine's load (6 to 27 minutes with two jobs). Three parts of the testbench set the
cost per cycle. The read-after-B checker compared each byte of an accepted AW with every byte of
every read in flight, and the reference model pruned the states of every word with a write in
flight at each B and each last R beat. These two cost the same per cycle at any build size. The
SRAM backdoor has one process per macro, 32 a bank at the default build against 2 at the small one,
and Verilator resumed each of them several times a cycle while it waited on an expression. The
checker now numbers the AWs and keeps for each byte the number of the last AW over it, which a read
beat compares with the number taken at its AR. The model prunes only the words whose write a port's
B floor has passed, and every dirty word after any other change to the states or the release of a
word held by a repair's reads. The backdoor processes wait on an event. Every check decides as
before: the simulator of record ran each test of ``dv/tb/tests.list`` with the former checker
search and pruning beside the new ones and found no decision that differed.

.. list-table::
   :header-rows: 1

   * - Run, processor time
     - Before
     - After
   * - default build, ``throughput_cube`` ended by ``+WATCHDOG=30000`` (about 21,000 cycles
       under load)
     - 2,924 s
     - 53 s
   * - small build, ``throughput_cube_small`` ended by ``+WATCHDOG=30000``
     - 4,151 s
     - 59 s
   * - one cycle of the load, default and small build
     - about 140 ms each
     - 2.2 ms each
   * - ``make test-cube-long``, 1,057,895 cycles
     - about 40 hours at that cost per cycle, stopped after 2 hours
     - 2,531 s (90 minutes of wall-clock time, 1.1 GB), pass: 0.888 of 8 x 32 bytes a cycle,
       patrol pass 1.000 of its interval
   * - ``make test-cube-small`` in the simulator of record, wall-clock time
     - 24.4 minutes in the dry run of the CI script
     - 48 s, pass: 0.887, patrol pass 1.000 of its interval

The simulators differ as follows.

.. list-table::
   :header-rows: 1

   * - Difference
     - Effect and handling
   * - Verilator is two-state and starts every variable of the design and the testbench from a
       random value (``+verilator+rand+reset+2``, seeded by the test's seed). The simulator of
       record starts the design from random two-state values and the testbench from X.
     - A testbench variable read before it is written holds a number in Verilator and X in the
       simulator of record, so a loop or branch on it behaves differently. The cycle count is set
       in its declaration, and the model's injection draw loop skips the edges outside a draw.
       Before that change the draw loop ran for up to 2^63 iterations at the first clock edge in
       Verilator whenever the unset count was negative, which stopped simulation time in
       exclusive, wrap_top, random_bp, random_deep and rmw_random.
   * - The order in which initial blocks start at time 0 is not the same.
     - No process reads a testbench variable at time 0 before it is set.
   * - ``$urandom`` gives different sequences from one seed.
     - A random test makes different traffic in each simulator. Both runs are checked against the
       model.
   * - Verilator refuses a blocking assignment to a flop that the design drives with non-blocking
       assignments.
     - cfg_mismatch deposits its mismatch with a non-blocking assignment at a falling clock edge.
   * - Verilator does not check the sequence operators ``or``, ``within`` and ``[->N]``.
     - No checker uses them.
   * - A read of an associative array entry that does not exist returns the default value of the
       element type. Verilator gives that default a random value at the start
       (``--x-initial unique``), and the simulator of record gives X with a warning.
     - In Verilator the read takes its branches on random fields, and in the simulator of record
       a branch on X takes its else arm without a failure. The model read the record of a write at
       its B after the install of a spare-row repair had taken the write into the word's states and
       dropped its record. In Verilator ``repair_random_w128`` then saw a false uncorrectable event,
       and in the simulator of record the same test passed with the warning. The model now keeps
       such a record until the B, and the 23 repair tests pass in both simulators with it. A
       missing-entry warning in a simulator-of-record log is a model fault.
   * - Verilator warns that the remap entries of every bank have drivers of different clocking,
       because ``remap_flip`` deposits into them from a testbench process.
     - The warning is not fatal and the deposit acts as an upset in both simulators
       (``repair_case21_remap_flip``).
   * - Verilator writes a run's output to its log in blocks.
     - A run that the wall-clock limit ends can leave its log without the last lines, or empty.
   * - Verilator is slower than the simulator of record on tests that keep every port busy with
       bursts. Run side by side on the same machine, patrol_late (about 9,500 cycles with every
       port reading 16-beat bursts) took 1,333 s in Verilator and 421 s in the simulator of record,
       compile included. In a profile of corner_turn_cube_small, three quarters of the time went
       to the one generated function that holds the clocked blocks of the design and the bound
       checkers.
     - Every such test ends within the wall-clock limit of 3600 s.

The cycle watchdog counts clock edges in its own process and fails a test that runs past
``+WATCHDOG`` cycles (2,000,000 by default). A second watchdog fails a test that makes no
progress for ``+STALL`` cycles (200,000 by default), where progress is a handshake on any AXI
channel or on APB, or a change of a Q-channel request or acceptance. No test of the lists waits
that long without one, and a hung design is found ten times sooner. A loop that never waits for time stops every process,
the watchdog too, in both simulators, so ``dv/run_test.sh`` also ends every run after
``TEST_TIME_LIMIT`` seconds of wall-clock time (3600 by default) and fails it.

Coverage
--------

``make coverage`` builds the codec, crossbar and RMW benches and the top-level testbench in
Verilator with line coverage and the covergroups (``--coverage-line --coverage-user``), runs them,
merges the data with verilator_coverage and writes ``build/cov/report.txt`` with a table of the
files of ``rtl/``. The top-level runs are every test of the full and small builds in
``dv/tb/tests.list``, the random and repair random tests of each sweep build, the runs of
``COV_TOP_SWEEP`` whose bins no other build has (the stored and read-return sweeps at t = 3, where
errors reach weight 4, and ``cov_decode`` at 32 banks) and the long runs ``hard_count_saturate``
and ``repair_dropped_saturate`` from ``dv/tb/tests_long.list``.

Up to ``COV_JOBS`` builds and runs go side by side. Each Verilator build starts its own runs in a
sub-make once it is built, so the runs of one build go ahead while the next build compiles. The
testbench builds compile one at a time (``COV_BUILDS``) in the order small, full, w128, t3, b4,
b32 and p1, because one compile can take several GB, and the unit bench builds compile one at a
time beside them, the default builds first. A build runs its long runs first and then its tests
in list order. A failed build stops only its own runs, which the output lists as not run.

Line coverage counts a source line once when it lies in a block or an arm that Verilator
instruments, and counts it hit when one of them ran. Branch coverage counts every arm that
Verilator instruments: both arms of an if, each else-if and case item, and both sides of the
conditional operator. Continuous assignments carry no points, so the top, the AXI port, the
encoder, the syndrome and the Chien search have no figures of their own. The check fails when
``rtl/`` is below 90 % of its lines or branches, a file is below 80 % on either, a file of the RTL
list has no data, a line of the data cannot be parsed, an exclusion matches no point (its line has
moved), an answer matches no bin (the bin has gone), a corner case is not hit in the run of its own test, a bin that no test hits has no
answer, or an answer matches a bin that a test hits.

Exclusions are listed with their reasons in ``dv/cov/exclusions.tsv``, the answers for bins that
no test hits in ``dv/cov/unhit_bins.tsv``, and the corner cases with the tests that must hit them
in ``dv/cov/corners.list``. An answer says why its bins cannot be reached: the burst or access is
illegal by the interface specification, or the design's rules exclude it, with the argument. Every
other bin is hit by a test. The directed tests ``cov_bursts``, ``cov_decode`` and ``cov_inject``
cover the crosses: every legal burst type, size and length class written and read on every port,
a clean, corrected, uncorrectable, address-error and poison word of every bank read through every
port, a partial write, the patrol and an exit scrub pass, and every fault kind with every target
and trigger, armed and seen to fire. The covergroups sit in the bound checkers: bursts by type,
size, length class and port and the decodes by outcome, source and bank (``sk_top_cov``), fault
kind by target and trigger, error weight by region and back-to-back firings (``sk_inject_chk``),
Q-channel transitions and deny reasons (``sk_pwr_chk``), lock hits by requester kind and three
corner cases (``sk_rmw_chk``), a write and an event in one cycle and a saturated ``HARD_COUNT``
(``sk_errlog_chk``), remap lookup hits by access kind (``sk_bank_chk``), and repair results by
trigger, copy outcomes, merges by kind and served-by-spare mark, drops and the wait of a held
request (``sk_repair_chk``). The decoder comparison's covergroups (``sk_dec_cov``) are sampled at the lane
output register from the copies' results of the cycle before, which the comparison saw: flagged
accesses by source (each port, engine read, repair copy read, patrol read, exit-pass read) and
kind of disagreement (path, outcome, data, error count, error positions, syndrome), and by source,
point (fast or slow) and cause (a copy fault or a self-test). ``dec_sources`` and
``dec_selftest`` hit every bin. The same checker fails a run when an access is flagged with copies
that agree, or handed on unflagged at the fast point with copies that differ. The chirp covergroup
(``sk_chirp_cov``, bound into the scrubber) crosses the window phase (ramp, guard, open, and closed
after it opened in the gap, which is a ``WINDOW`` close) with the patrol action (a patrol read
presented, granted, granted and counted by the rule of ``SCRUB_FORCED``, or a visit skipped) and the
credits against the lag limit K (below K, at or above it), with alignment on. The scrubber's ports
give the requests, accepts and visits, the synchronized level comes from ``sk_chirp``, and the
credits are rebuilt from the start of each pass, ``SCRUB_PERIOD`` and the visits, so they can lag
the design's count by a cycle. A request counts as presented only while no exit pass is pending or
active, since exit passes share the requester. Array bins are numbered from the first value of their range, so
``weight[0]`` of ``cg_err_weight`` is an error of weight 1.

``make coverage-ci`` is the subset for CI. It runs the 41 short top-level tests of ``COV_CI_TOP``
and the long run ``repair_dropped_saturate``, all of the small build, so one testbench build serves
them, and it needs neither the unit benches nor the galois vectors. They include every corner-case
test but ``hard_count_saturate``, ``patrol_regs``, which is the one test of the small build that
reads ``SCRUB_LAST``, and twelve directed repair tests, which hit every bin of the repair and
spare-lookup covergroups that a top-level test hits, the full pending set and the saturation of
``REPAIR_DROPPED`` among them. The decoder comparison tests ``dec_sources``, ``dec_permanent`` and
``dec_selftest`` are among them, because no other test flags an access, so without them the
comparator's mismatch paths and the consumers' handling of flagged reads would count as unreached. The subset is held to the same line, branch and file targets. It
lists the bins that it leaves unhit and the answers that match no bin without checking them, fails
on an answer that matches a bin that it hits, and skips the corner cases of the tests that it
leaves out. The spare rows use the flop branch of the SRAM wrapper, so every build counts the wrapper's
points. On the shared build machine, with other jobs keeping its load average between 35 and 45,
``make coverage-ci COV_JOBS=2 JOBS=2`` took 11.3 minutes of wall-clock time from an empty build
folder, of which the testbench build took 8.2 minutes.

``make cov-report`` merges and checks whatever runs have left in ``build/cov/dat``.

Mutants
-------

The mutant table ``dv/mutants/table.tsv`` holds one-line faults planted on purpose, to show that
the tests can fail. A row gives the unit, the file and line, the operator, the old and new text,
and the make target that must fail on it. ``dv/mutants/mutants.py draw`` picks the lines of the
given files with ``shuf`` from a fixed seed and takes each fault from a fixed list of operators. A
line whose text repeats in its file is not drawn, because a row follows its line by text when the
line moves, and neither is a generate condition, which is decided from parameters. ``--match``
limits a draw to the lines whose code matches a pattern, to draw in one part of a unit.

``make mutants`` applies each row to its own copy of ``rtl/`` under ``build/mutants`` and runs the
row's target there. A row is killed when a test ran and failed. A row that does not build, or whose
line is gone, fails the run and leaves the table. The targets are listed in
``dv/mutants/area.mk``. Most name a few short top-level tests in the simulator of record, and make
stops at the first that fails. A target may also name a unit proof, which kills the row with a
counterexample, or an equivalence proof (``mut-equiv-*``), which settles the row as equivalent
when eqy proves the copy equal to ``rtl/`` at parameters where the line is elaborated. At most two
surviving rows are waived, with their reasons in ``dv/mutants/waivers.tsv``. Any other survivor is
a test gap. It stays in the table and is listed in ``dv/known_issues.list`` as ``mutant-ID``.

Every unit has at least four rows and every file of ``rtl/`` with logic at least two, except where
the operators match fewer lines. ``sk_sync3.v`` and ``sk_bch_syn.v`` have one such line each,
``sk_axi_port.v`` holds only connections, and ``sk_clock_gate.v``, the behavioural stand-in for
the kit's clock gate cell, is not drawn.

A whole run with two jobs took 37 minutes on the loaded build machine. The rows whose test hangs
cost most. The progress watchdog ends such a test after 200,000 cycles without a handshake.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of the codec, the reorder buffer, the hazard table, the
crossbar and its windows, the bank's remap lookup, the decoder comparator, the repair unit, the
chirp window and the whole design. A proof passes only on a pass from the tool, and a
counterexample, a time-out or an undecided run fails it. Bounded proofs state their depth in cycles
from reset.

The bank harness (``formal/bank/sk_bank_fv.sv``) drives one ``sk_bank`` with 16-bit words, t = 2
over GF(2^5), 8 rows and 2 spares from free inputs that keep the interface contract: the clock
enable is high, a fill row and an access never meet, and an install comes from the
read-modify-write source after the reset fill has passed the spare rows, into a spare that was
never installed, for a row that no spare holds. It tracks one row and one macro address, free
inputs held from the first cycle. It asserts that no row is valid in two entries, that a read of
the tracked row after its install returns the last word written to that row, and that a read of a
row without a valid entry whose macro address, address faults included, is the tracked one
returns the last word written there. It also asserts that the spare of an entry never installed
holds the poison word of fold {0, bank} from the cycle after the reset fill wrote it, compared with
the harness's own encoder. ``make formal-bank`` proves the four properties unbounded
(abc pdr) and reaches its cover points (an install, a remapped read with a flipped macro row, a
read of the macro with both entries valid) within 8 cycles. The bank's array holds 216 bits at
this size, so the wrapper builds it from flops, and only the clock gate is a formal stand-in.

The whole-design harness (``formal/top/sk_ecc_fv.sv``) drives one port of the build with 16-bit
words, t = 2 over GF(2^5), 4 banks of 8 rows and 1-bit IDs, with single-beat full-size bursts, APB
idle, QREQn high and the injection strap low. Its AXI source keeps a valid and its payload until
taken. It tracks one word, a free input held from the first cycle, and one write to it and one
read of it, both chosen by free inputs. It asserts that every B and R answers an outstanding
request of its ID, that every R is its burst's last, that a write to the cube is answered OKAY,
that no access reaches a macro with its clock enable low, and that the tracked read, accepted
after the tracked write's B, returns that write's bytes with OKAY unless another write to the
word overlapped. The macros, the register file and the bank clock gate are formal stand-ins.

.. list-table::
   :header-rows: 1

   * - Make target
     - Environment
     - Engine and depth
   * - ``formal-top`` (in ``make formal``)
     - free traffic from reset
     - SMT bounded, 12 cycles
   * - ``formal-top-cover``
     - at most one write and one read
     - SMT cover of every step to a read after B, 34 cycles
   * - ``formal-top-single``
     - at most one write and one read
     - bit-level bounded, 36 cycles
   * - ``formal-top-deep``
     - no request until every bank has finished its fill, then free traffic
     - bit-level bounded, 28 cycles

The interface specification lets a request wait in its queue while its bank fills. The deep
environment leaves out such requests, whose acceptance ``formal-top`` covers up to its depth and
whose service ``formal-top-single`` covers for one write and one read. The bit-level engine takes
no undefined value, so its runs turn every undefined bit of the netlist into a free input, which
only adds behaviours. The variable with the anyconst attribute is not used for the tracked word,
because the formal front end ties it to an undefined value that the solver may choose afresh in
every cycle.

Continuous integration
----------------------

``bash .ci/run`` installs what the tests need and then runs its steps side by side, each into its
own log under ``build/ci``. Lint, elab, the proofs of ``make formal`` and the coverage subset
(``make coverage-ci``) start at once, beside the galois vectors, which are written for the six
codec builds side by side. Once the vectors are written, the leaf runs of the test command start.
These are the top-level tests in the simulator of record, the unit benches, and the RMW bench in
Verilator at the default build only. The mutants start with them, three rows at a time. The proof
rows go first, then the rows of the repair, bank-spare and top-level targets (``MUT_LONG`` in
``dv/mutants/area.mk``), and the short unit rows fill the end. The proofs run two at a time. The
repair proof's unbounded task and its bounded task at four banks are targets of their own
(``formal-repair-prove`` and ``formal-repair-wide``) at the head of the list, so that they start
first and run side by side, because each takes several minutes and together they set the end of
the formal step. The
test step starts its twenty slowest top-level tests first and the runs behind a Verilator build
or a full codec sweep file next, so that the crossbar, RMW and codec builds no longer start at the
end of the list. The coverage subset writes no galois vectors, since none of its runs reads them.
The script prints the counts and the wall-clock and processor time of every step when every step
has ended. Outside CI, ``make test`` also runs the Verilator top-level tests given under
Simulators.

CI is bound by processor time. The steps need about 8,000 to 9,500 s of it, depending on the
machine's load, of which the test step takes 60 % and the mutants 24 %. The longest chain of work
that must run in order is the coverage subset's testbench build and its runs, about 5 minutes on
an idle machine, so the run ends when the test step has worked through its share. On an idle
8-core machine the script is estimated at 17 to 19 minutes, from the processor time of every run
spread over eight cores in the order that the script starts them. Two profiled runs of the script
on clean clones, at ``nice -n 10`` beside other jobs, gave these figures.

.. list-table::
   :header-rows: 1

   * - Step
     - Before the present order (commit ``19863cb``), load average 30 to 90
     - Present order (commit ``c3ddd46``), load average 30 to 54
   * - galois vectors
     - 50 s, 146 s of processor time
     - 76 s, 110 s
   * - lint
     - 2,827 s, 259 s
     - 1,168 s, 209 s
   * - elab
     - 3 s, 2 s
     - 5 s, 1 s
   * - formal
     - 2,973 s, 498 s
     - 1,122 s, 375 s
   * - coverage subset
     - 3,574 s, 689 s
     - 1,302 s, 485 s
   * - test
     - 4,395 s, 5,598 s
     - 1,901 s, 4,938 s
   * - mutants
     - 4,169 s, 2,249 s
     - 1,743 s, 1,926 s
   * - whole run
     - 74 minutes, 9,461 s
     - 33 minutes, 8,060 s

The same runs take less processor time at a lower load, so the two columns compare the order
only through the end of each step. In the first run the six crossbar builds started after the
last top-level test and ran alone for the last 4 minutes, and the coverage subset wrote the
galois vectors a second time beside the vector step. Both runs passed every step with 439 runs and
one known failure.

With the duplicated decoder the script ran twice on clean clones. On commit ``9d36000`` it failed
two steps: four mutant rows whose lines the change had moved, and a coverage exclusion at a moved
line. On commit ``5b86b71``, with those rows replaced and the exclusion moved, it passed every step
with 490 runs and no known failure in 19 minutes (1,132 s) at a load average of up to 44, with the
whole coverage run beside it. The formal step set the end at 1,122 s, the test step took 691 s and
the mutants 610 s.

A run of the script on a clean clone of commit ``c5ffd2d``, with the rebuilt repair unit and its
new tests, on an almost idle machine (load average 3 to 25), passed every step with 456 runs and
no known failure in 20 minutes (1,198 s). Its steps took, in wall-clock and processor seconds:
vectors 31 and 114, lint 401 and 186, elab 2 and 1, formal 1,185 and 887, coverage subset 596 and
509, test 775 and 3,632, mutants 575 and 1,386. The formal step set the end: the repair proof's
unbounded task took 646 s and its bounded task at four banks about 500 s, one after the other.

With those two tasks side by side (commit ``a676bf4``), the formal step alone,
``make -k -j2 formal-codec $(make -s print-formal-targets)``, passed every proof in 504 s and 749 s
of processor time at a load average of 24 to 43. ``formal-repair-prove`` took 450 s and
``formal-repair-wide`` 323 s, and the other proofs about 180 s together.

Results and runs
----------------

The README gives every measured figure with its target, the make target that measured it and the
commit of the run. The older figures were recorded without the commit of their run, and for them
the README gives the commit that recorded the figure in its present form. The runs were made on the shared 8-core build machine beside other jobs, so wall-clock times are
upper bounds, and the load average is given where it was recorded.

Throughput
~~~~~~~~~~

The cube load has four ports writing 16-beat range lines and reading 16-beat INCR bursts a chirp
stride apart, with the patrol at ``SCRUB_PERIOD`` 8. Its throughput is taken from the first beat
to the last. On the small build (``make test-cube-small``) commit ``63782a4`` gave 0.887 of
8 x 32 bytes a cycle and a patrol pass of 1.000 of its interval of 32,768 cycles, in 129 s. At the
default build the run lasts one full pass of 1,048,576 cycles. In the simulator of record
(``make test-top-sim-throughput_cube TB_LIST=dv/tb/tests_long.list``) it gave 0.888 and a pass of
1.000 of its interval.

In Verilator (``make test-cube-long``) the default-build run gave 0.888 over 1,057,895 cycles and
a pass of 1.000 of its interval on two commits. On ``63782a4`` it took 137 minutes at a load
average of up to 50, of which the build took 27 minutes and the run 6,653 s. On ``25045ea`` it
took 42 minutes at a load average of 17 to 37, with a build of 3 minutes and a run of 2,362 s. The
testbench changes that made this run possible are described under Simulators.

The corner-turn load (``corner_turn_cube_small``) reads one word down 16 chirps as 16 single-beat
reads and is otherwise the cube load on the small build. It has no target, and gave 0.884 with a
patrol pass of 1.000 of its interval. ``throughput`` writes 16-beat range lines and reads 16-beat
bursts 4 KiB apart with the patrol off, and gave 0.883 over the whole run. ``stuck_bit_stream``
streams reads with a stuck bit in one bank and gave 0.993 over the whole run.

Chirp-aligned patrol under load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``chirp_cube_small`` (CI) and ``chirp_cube`` (the default build, from ``dv/tb/tests_long.list`` in
Verilator with ``make test-chirp-cube-long``) run the cube load with chirps of 1,536 cycles of ramp
and 512 of gap (75 % ramp duty, jitter of 2 cycles), ``GUARD`` 16 and ``WINDOW`` 0. The lag limit
is the specification's setting that defers a whole ramp, from the longest ramp the synchronized
level can show (100 at ``SCRUB_PERIOD`` 16). The period is 16 rather than the 8 of the cube target,
because at 75 % duty a period of 8 asks for a patrol read every second cycle of every window, the
requester's own limit, so the patrol could not keep pace in the windows as the setting assumes.
The patrol first runs without alignment for 8 chirps, then with alignment from word 0 for whole
passes. The testbench counts port beats in the cycles with ``chirp_ramp`` high, and the chirp
covergroup's checker counts the patrol reads accepted while the synchronized level is high: those
requested before the window closed (the exception of ``SCRUB_FORCED``), those of a word whose lock
the patrol had waited on, and the others, which must be none. ``SCRUB_FORCED`` must equal the
count by its own rule, and every aligned pass must end within 110 % of its interval and within
``SCRUB_PERIOD x (BANKS x ROWS + K)``.

``random_chirp`` and ``random_chirp_BUILD`` run random bursts of every port with partial writes and
stored errors, with the patrol aligned throughout and chirps of random lengths and jitter. One
control process runs stored and read-return fault campaigns of 1 to t + 1 bits, retention of a
random bank (every other request made with new bursts held back until the ports are idle, since a
busy bank is denied, and an accepted bank left through its exit pass), and changes of the chirp
timing, ``GUARD``, ``WINDOW``, the lag limit and ``ALIGN``, and stuck input levels. Stored faults
take their masks from the registers, because a stored fault with an LFSR draw does not always get
the mask that the model draws. ``random_dec`` shows the same with ``+N=1600`` at seeds 13, 14 and
16 on commit ``e8f2c51``, though no listed run meets it, and which side is wrong is not yet known. ``nl_chirp`` checks ``CHIRP_COUNT``, the
window bit of ``SCRUB_POS`` in the middle of ramps and gaps, an aligned pass and ``SCRUB_FORCED`` at
the ports and registers alone, for ``make test-netlist``.

The runs below were made in the simulator of record on commit ``b75bee7``.

.. list-table:: Cube load with chirps
   :header-rows: 1

   * - Figure
     - ``chirp_cube_small``
     - ``chirp_cube`` (default build)
   * - port throughput in ramps, without and with alignment (share of 8 x 32 bytes a cycle)
     - 0.891 and 0.890
     - 0.890 and 0.890
   * - port throughput in gaps, without and with alignment
     - 0.892 and 0.885
     - 0.892 and 0.886
   * - patrol reads accepted in ramps with alignment: requested before the window closed, waited
       on, other
     - 2, 0, 0
     - 106, 0, 0
   * - ``SCRUB_FORCED``
     - 0
     - 0
   * - aligned pass, cycles and share of its interval
     - 65,523, 1.000
     - 2,097,139, 1.000
   * - wall-clock time
     - 28 s
     - 369 s

At ``SCRUB_PERIOD`` 16 the patrol takes one bank access in 16 cycles against the ports' eight
channels, so moving its reads into the gaps leaves the ramps' throughput as it was and lowers the
gaps' by less than one hundredth. The figure in Verilator (``make test-chirp-cube-long``) was not
run. On commit ``b75bee7`` ``random_chirp`` failed at every build on the model's count of
``SCRUB_FORCED``, which took in the exit passes' reads, while the design's count equalled that of
the chirp covergroup's checker by the specification's rule. With the model counting patrol reads
only, ``random_chirp`` at all seven builds, ``chirp_cube_small``, ``nl_chirp`` and
``make test-netlist-rtl-nl_chirp`` passed in the simulator of record on commit ``9f6c402``, and the
same tests passed in Verilator, where ``chirp_cube_small`` took 91 s.

Arbitration and waits
~~~~~~~~~~~~~~~~~~~~~

In ``rmw_starve`` the reads of a word under a stream of partial writes waited 30 cycles at worst,
where the target asks only for a bound. ``intake_patrol`` and ``intake_fault`` put a patrol
write-back and a stored fault on a word that one port relocks with partial writes at every
release. Each was taken after at most 2 locks of the word by others, against the bound of
``PORTS + 3`` (7). In ``wrr_shares`` two ports saturating one bank at weights 15:1, 8:8 and 1:15
got shares of 0.9375/0.0625, 0.5/0.5 and 0.0625/0.9375, and one port streaming one bank got one
access a cycle (1.000).

The RMW bench runs ``repload.default.21`` and ``repload.b4.23`` hold a continuous partial-write
load on the word of a repair. The repair waited at most 110 cycles at the RMW intake at the
default build and 129 at four banks. The bench's bounds were 420 and 455 cycles, which is
``PORTS + 3`` times the longest entry life of the run plus two.

The RMW bench's fault runs (``fault.default.27``, ``fault.b4.28``, ``fault.p1.29`` and
``fault.t3.30``) flag 30 % of the engine's reads as the decoder comparator does, at the fast point
or at the slow exit, with repairs handed off one at a time. The bench model expects a second read
under the lock after a first flag, the normal outcome when that read passes, and after a second
flag a poison write over the raw data with SLVERR, a write-back with no write, or a repair retired
with the fault outcome and no write. In ``fault.default.27``, 506 partial writes, 119 write-backs
and 85 repairs were flagged once, of which 165, 36 and 25 were flagged again, and the 65 stored
faults whose read was flagged were applied as usual. Four planted faults in a copy of the engine
(no second read, a write-back written after two flags, the retry bit never cleared, the flag
ignored by the merge) each failed the bench and the bound checker, and the first, second and
fourth also fail ``make formal-rmw``.

``repair_pick_bound`` makes a hard fault on every lane in one window, the scrubber's from the
patrol's first read, while a command is written every two cycles. The request of the lane picked
last is then held for 12 cycles, the bound of 2 x ``LANES``, and the repairs retire in pick order.
The patrol is placed, so the model predicts every pick, check and result, and the test compares
the model's twelve picks, a command and a lane in turn from port 1 to the scrubber and port 0
last, with that order, beside the order in which ``REPAIR_ADDR`` changes.

Patrol slot
~~~~~~~~~~~

The guaranteed slot is shown by a wide margin only below the patrol period of the targets. At
``SCRUB_PERIOD`` 8 with 16 banks the patrol reaches a loaded bank once in 16 credits, that is 128
cycles. Ports at weight 15 against the scrubber's 1 hold its read there for about one weighted
turn of 121 accesses, so without the slot the pass is late by only 36 cycles (``patrol_starve``).
With every port streaming reads and writes to bank 0 at ``SCRUB_PERIOD`` 4, the pass takes 1.892
of its interval without the slot and 1.000 with a backlog of 4 (``patrol_starve_short``).

Drain margin
~~~~~~~~~~~~

``repair_pick_drain`` places a partial write of a primed word so that the engine's read of it
comes in each cycle from 4 before its bank's drain to 12 into it, one run each. The engine takes
no new entry in the drain, so its read reached the bank in the drain only from 18 to 16 cycles
before the retention response, the first drain cycles, and the later drain cycles were not reached.
Every one of the 17 runs was denied, so no bank was retained with a repair request held at or
after its deny test. A run that retains the bank fails if the engine's read was accepted in the
drain, or if the model's record of the bank's repair work holds a request in or after the last
drain cycle.

``repair_pick_retention`` holds a request ten cycles behind other lanes and commands and puts the
last drain cycle of its bank in each of 12 cycles around it. The test takes that cycle from the
ports, as the last of the three cycles in which ARREADY is held low at every port, and the
response came in the cycle after it in every run. The request is work through its check, so the
bank must deny exactly when the last drain cycle or the cycle before it holds the request, and
QACTIVE must follow the request's work in every cycle. Both held in all 12 runs, 8 denied and 4
accepted. A scratch copy of the model that checks requests one cycle late fails the test on 12
QACTIVE samples and one accepted retention, where it passed the earlier form of the test, which
allowed either outcome in the cycle of the check.

Ordering models
~~~~~~~~~~~~~~~

``make model`` runs the pipeline and message models, each also with spare-row repair, and every
property holds. The pipeline model explores 1,207,064 states, and 1,485,090 with repair. The
message model explores 1,237,930, then 5,758,406 with repair and 3,734,842 with two spares. The
longest run took 142 s on two threads. Each of the 17 runs with a rule switched off finds its
counterexample.

Unit proofs
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Make target
     - Size and properties
     - Result
   * - ``formal-codec``
     - 16 data and 4 address bits, t = 2 over GF(2^5) and t = 3 over GF(2^6).
     - bounded at depth 9 after an unbounded encoder lemma
   * - ``formal-rob``
     - 8 slots and a 3-cycle full path. Every allocated beat leaves R once, in allocation order,
       with its own ID, RLAST, response and data.
     - unbounded, k-induction at depth 6
   * - ``formal-rmw``
     - 4 entries, repair entries included. There is one lock per word and no grant to a locked
       word. A lock is released only after its write is accepted, and B comes exactly after it.
       The accesses of a repair carry its tag and spare, and its completion comes once and
       exactly after its write, or after its second flagged read with the fault outcome. A read
       that the decoder comparator flags is followed by exactly one more read of the entry, with
       no write or release between. After a second flag a partial write is encoded as poison and
       its B is SLVERR, and a scrub or repair entry writes nothing. An intake source that is
       passed over loses only to one passed over earlier, at most ``PORTS + 2`` times.
     - unbounded, PDR (38 s) and k-induction at depth 4; 12 cover points at depth 20, a twice-flagged
       partial write's SLVERR the deepest at step 16
   * - ``formal-bank``
     - 16-bit words, 8 rows and 2 spares. No row is valid in two remap entries, a remapped row
       reads the last word written to it, and a row without an entry reads the macro. The spare
       of an entry never installed holds the poison word of fold {0, bank} after the reset fill.
     - unbounded, PDR
   * - ``formal-repair``
     - 2 banks, 8 rows, 2 spares, one port (three lanes) and a pending set cut to 3. A shadow of the
       request path built from the unit's ports alone (holders with merge, hold and drop, the pick
       order, the check two cycles after the pick, codes, marks with the silent merge, pending set,
       repair in flight, spares in use, busy, banks pending, ``REPAIR_DROPPED`` and the hand-off)
       predicts every output of the unit. The offer is the oldest pending repair whose bank runs,
       with its reserved spare, and never while one is in flight. No spare is given out twice, a
       command is never dropped and is checked in its fourth cycle, a lane request is picked within
       ``2 x LANES`` cycles, and the pending set gains at most one entry a cycle, at its lowest free
       slot. A retirement with code 9 lowers its bank's ``SPARES_USED`` by one, marks no list
       entry, and its spare can be handed off again. The same shadow and properties run as
       assertions in every top-level simulation.
     - unbounded, PDR (266 s), and bounded at depth 13 with 4 banks and a pending set of 4 (192 s),
       the longest path from a hard fault to its result, because PDR at 4 banks did not finish in
       30 minutes; 23 cover points reach every result code, code 9 by either trigger, a spare
       given back by code 9 and handed off again, a holder drop and merge, a check drop, the full
       pending set and the ``2 x LANES`` wait
   * - ``formal-repair-ports4``
     - The harness, properties and cover points of ``formal-repair`` at 2 banks, 4 rows, 2 spares,
       four ports (six lanes, as in the default build) and a pending set cut to 3.
     - unbounded, PDR (342 s); the 23 cover points within 14 steps, the ``2 x LANES`` wait of
       12 cycles the deepest
   * - ``formal-chirp``
     - Full 16-bit ``GUARD`` and ``WINDOW`` with the level, ``ALIGN`` and both fields free in every
       cycle. Counts kept from the ports (guard, open cycles, spent, rises), in the module
       ``sk_chirp_shadow`` that the proof and the bound checker share, decide every output. The
       window is closed in a cycle of L high and after a cycle with alignment off or L high, stays
       closed while the guard count is below ``GUARD`` and once ``WINDOW`` is spent, and opens in
       the cycle after the guard is met otherwise. ``CHIRP_COUNT`` equals the rises of L. The bound
       checker ``sk_chirp_chk`` asserts the same rules in every top-level simulation.
     - unbounded, PDR (4 s); 7 cover points with the configuration held, the deepest (a third
       rise) at step 6, a window after a spent one at step 5
   * - ``formal-xbar-win``
     - 4 entries. Per bank, entries leave in push order, each once, and a partial word is
       offered only with no older entry of its bank.
     - unbounded, k-induction at depth 4, and bounded at depth 9 with 8 entries
       (``formal-xbar-win8``)
   * - ``formal-xbar``
     - One access a bank and a requester a cycle, with the fields of the accepting requester,
       the guaranteed slot of the scrubber, and returns to the right lane.
     - unbounded, k-induction at depth 4

PDR did not settle the repair proof at 4 banks within 30 minutes, and each further step of the
bounded proof costs four to five times the one before, so the four-bank task stops at depth 13.
The four-port task is unbounded at 4 rows. It proves at the default build's six lanes the bound
that the interface specification gives for the check of a lane's request, 2 x ``LANES`` + 2
cycles after its hard fault. It takes about six minutes, so it runs outside ``make formal`` and
CI. At the ports a clean word read from its spare looks the same as one read from the macro row,
so ``nl_repair`` sees the spare in use only through the registers.

The hazard table proof checks the poison of a twice-flagged partial write where the engine encodes
it, not as the codeword at the port, because with the codeword compare PDR had not finished after
20 minutes (the proof takes 16 s without the flag properties). The bound checker compares the
written codeword with the poison encoding of its data in every simulation.

The 8-entry window is proved to depth 9 only, the unbounded window proof runs at 4 entries, and
the reorder buffer and hazard table proofs run at reduced sizes. The proofs read a copy of the RTL
in which every function is automatic, because the formal front end keeps the variables of a static
function called in a clocked block as shared registers.

Shared picks
~~~~~~~~~~~~

The age picks of the window, the RMW engine and the repair unit's offer are one module,
``sk_oldest``, and the lowest-set-bit picks of the RMW intake and of the bank arbiter are one
module, ``sk_lowest``. When
the window, the engine's intake and the repair offer moved to these modules, eqy proved each unit
equal to its version of commit ``e8f2c51``. Both sides were read with the Verilog front end, and
registers were matched by name. Every partition was proved by SAT induction at depth 5.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Partitions
   * - ``sk_xbar_win``
     - 16-bit words, 4 banks, one port, 4 entries
     - 347
   * - ``sk_xbar_win``
     - default build, 8 entries
     - 1,216
   * - ``sk_rmw``
     - 16-bit words, 2 banks, one port (4 sources), 4 entries
     - 1,437
   * - ``sk_rmw``
     - 16-bit words, 4 banks, four ports (7 sources), 16 entries
     - 3,334
   * - ``sk_repair``
     - 16-bit words, 2 banks, 2 spares, one port, pending set of 3
     - 347
   * - ``sk_repair``
     - the same with a pending set of 8
     - 412

The pending count of ``REPAIR_STATUS`` was a counter beside the pending set's valid bits and is
now counted from those bits. eqy matches registers one to one, so it cannot relate the removed
counter to the new count, and the ``sk_repair`` jobs drop that output from both sides. A
SymbiYosys proof of the old unit covers it instead: from reset, with every input free, the counter
equals the number of valid pending entries in every cycle (unbounded, PDR, at a pending set of 3
and of 8). Since the valid bits are proved equal above, the new count equals the old one. These
jobs were run once on the change and are not make targets. The repair proof also checks the count
against its shadow (``a_pend_n``).

On commit ``0633965`` the proofs that read the changed units passed (``formal-repair`` with its
unbounded task in 698 s and its bounded task in 283 s, ``formal-xbar-win``, ``formal-xbar-win8``,
``formal-xbar``, ``formal-rmw`` and ``formal-top``), as did the crossbar and RMW benches in both
simulators (17 and 28 runs each) and 72 top-level tests in the simulator of record: every repair,
RMW, intake, random and decoder random test and the weighted-share test. Four of them (``random``,
``rmw_random``, ``repair_random`` and ``repair_pick_bound``) also passed in Verilator.

With the SystemVerilog front end, eqy cannot partition a unit whose function is called more than
once, because that front end reports multiple drivers on the function's argument. The Verilog
front end, which the jobs above and the mutant equivalence targets use, has no such report.

Whole-design proofs
~~~~~~~~~~~~~~~~~~~

The whole-design proofs use the harness described under Formal proofs, at 16-bit words, 4 banks of
8 rows and one port. They check that every B and R answers an outstanding request of its ID, that
a write to the cube is answered OKAY, that no macro is accessed with its clock gated, and read
after B.

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
     - Time
   * - ``formal-top``
     - bounded at depth 12, which ends during the zero fill and does not reach a read after B
     - 48 s
   * - ``formal-top-cover``
     - shortest trace to an R that follows the B of a write to the same word, at step 33
     - 653 s
   * - ``formal-top-single``
     - bounded at depth 36, past the read after B at step 33
     - 724 s
   * - ``formal-top-deep``
     - bounded at depth 28, nine cycles of traffic after the fill, which do not reach a read
       after B
     - 395 s

Read after B is therefore proved only with at most one write and one read. The shortest trace,
found with one write and one read, spends steps up to 8 in the reset and QREQn synchronizers and
steps 9 to 16 in the zero fill. The banks run from step 18, B comes at step 22, AR at 23 and R at
33. A trial run with two writes and two reads reached step 25 in 409 s, with each further step
taking about a third longer than the one before, so it was stopped. With unconstrained traffic the
solver time grows about fourfold with every cycle of traffic past the eighth. ``formal-top``, which
CI runs, stops inside the fill. ``formal-top-deep`` holds requests back until every bank has
filled and stops nine cycles later, while the shortest trace needs 15 cycles after the fill to
return the read. In the deep environment the fill cycles cost the solver almost nothing, so fewer
rows would not take the proof further, and every proof keeps 8 rows. An unbounded PDR run on the
deep environment, made outside the make targets, gave no answer within 900 s.

With more than one request in flight, read after B rests on the proofs of its parts (hazard
table, reorder buffer, window order) and on a bound checker in every top-level simulation at full
size. That checker skips a byte while a write to it is in flight and stops once the injection unit
is unlocked. A zero fill sets every byte of its bank to zero in the checker, and a byte with a
write in flight at the fill stays open until no write to it is in flight. A read accepted after
QACCEPTn of its bank fell waits for the exit (interface specification, Q-channels), so after a
zero-fill exit it is held to zero wherever no write to the byte was in flight at its AR. A read
accepted before the fall keeps the expectation of its AR.

Codec sweep
~~~~~~~~~~~

``make test-codec`` checks against galois every single and double error at the default build and
at 128-bit words, every double error at t = 3, and random t + 1 errors at every build. It passed,
with every error of up to t bits corrected and every t + 1 error tried detected.

Model limits
~~~~~~~~~~~~

In random traffic the hard-fault prediction of the model checked 349 events against the repeat
list in ``random_flips``, with no hard fault and none given up. In ``random_hard`` it checked 766
events with 37 hard faults, and gave up none.

The reference model keeps at most 4096 possible states per word. It places injection triggers and
the order of events and writes at the error log from a monitor of the bank accesses, which the
netlist runs leave out. Its hard-fault prediction stops for the rest of a test at an address where
an event and a write may have met in either order. That remains possible with patrol write-backs,
with exit-pass write-backs in the netlist runs, with partial writes of several ports in flight on
one word, and with a stored fault meeting a partial write. The bound checker of the error log then
checks the hard-fault registers alone, and ``inj_race`` and ``inj_race_patrol`` are checked that
way throughout. An event of more than ``ECC_T + 1`` errors, whose outcome the code does not fix,
stops the prediction as well (``errlog_counters``, ``inj_on_error``). Every test prints how many
events the model checked against the repeat list and how many it gave up.

A patrol that is turned on while ``AUTO`` is 0, without ``+PATROL_PLACED``, is not placed. The
model then takes its events in visiting order once the test has turned the patrol off, keeps the
write-back image of every state beside it, and does not check the counters and captures until
then. The suite places the patrol in ``repair_patrol``, its sweep builds and
``repair_pick_bound``. The other tests that turn it on keep the settled form, and a run of them
with ``+PATROL_PLACED`` is given under Testbench. Neither form places the ``SCRUB_LATE`` bit.

APB transfer at the end of reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register block captures the decode of an access in its setup phase, which a setup cycle in
reset cannot do, and keeps that registered decode for timing. The interface specification
(Reset) therefore gives an APB access still open in the last cycle of reset one wait state in the
first cycle after reset and completion in the second. ``hunt_reset_apb`` checks the one wait state
of a read set up in the last reset cycle and none for the accesses behind it.
``hunt_reset_apb_held`` holds reads and writes open through reset, with the reset asserted before,
in and after the setup cycle, and checks the completing edge, the wait states reported by the
bus-functional model, the reset value read and the write applied. Both pass in the simulator of
record and in Verilator on the RTL of commit ``8417a07``. Against two altered copies of
``sk_regs.v``, one that adds a second wait state and one that no longer decodes an open access
after reset, both tests failed in the simulator of record, the first also through the register
checker and the bus-functional model. The altered copies were not run in Verilator.

Coverage runs
~~~~~~~~~~~~~

The whole run (``make coverage``) on commit ``63782a4`` took every top-level test of the small
and full builds, the random tests and sweeps of the sweep builds, the long runs, and the codec,
crossbar and RMW benches at every build, in 21 Verilator builds and 204 runs. It reached 100 % of
the 2,812 lines and of the 990 branches of ``rtl/``, with every file at 100 %. It hit 1,549 of the
1,644 covergroup bins, and the other 95 are answered in ``dv/cov/unhit_bins.tsv``. Every corner
case was hit. All 204 runs (160 top-level and 44 unit bench) passed at their first start, and the
run took 91.5 minutes at a load average of 13 to 53. The nine ``hunt_*`` tests added after that
commit were not in the run.

The CI subset (``make coverage-ci COV_JOBS=2 JOBS=2``) runs 38 short top-level tests and the long
run ``repair_dropped_saturate`` of the small build from one testbench build. Run alone on commit
``2c1f831``, all 39 runs passed, and it reached 100 % of the 2,742 lines and of the 1,012 branches
of ``rtl/``, with every file at 100 %. It hit 562 of 1,057 bins, every bin of the repair unit's
checker among them, and took 4.4 minutes with the testbench build. On commit ``63782a4``, with 33
tests, it took 65 minutes beside the other CI steps at a load average of 18 to 50. The whole run
has not been repeated on the rebuilt repair unit.

The whole run was repeated with the duplicated decoder on commit ``3669611`` (its testbench before
``repair_pick_full`` was reworked for the new timing): 248 runs, of which 247 passed and
``repair_pick_full`` failed in Verilator as it then did in the simulator of record. It reached
2,986 of the 2,987 lines and 1,076 of the 1,077 branches of ``rtl/`` (99.9 %), with the
answers of commit ``bf941f5``, whose first check on this data found four stale rows: the
exclusions of ``INJ_FIRED``'s and the pass-length counter's saturation had moved with their
lines, and two bins of a stored fault's second read were unanswered. The one line and branch
left is the saturation of ``DEC_COUNT`` (answered, no test). Every file has at least 98.9 % of its
lines and 96.1 % of its branches (``sk_errlog_dec``). It hit 1,720 of the 1,818 covergroup
bins, and every corner case in its own test. Two bins were neither hit nor answered, so the check
failed: a code 9 of an automatic repair, which no test made. The test ``dec_self_repair_auto``
(commit ``a7cc5d2``) makes one from an exit pass's hard fault, and with its one Verilator
coverage run added to the data of the whole run the check passes with 1,722 of the 1,818 bins
hit. The run took 56 minutes beside the simulator suite and the layout, at a load average of up
to 44.

The whole run was repeated with the chirp window on commit ``f757c85``. Every run passed. It
reached 3,025 of the 3,026 lines and 1,105 of the 1,107 branches of ``rtl/``, and the check failed
on two points without an answer: the saturated arm of the chirp window's guard count, which needs
65,535 cycles of a low input with alignment on, and the bin of a forced read below the lag limit
after a window closed on ``WINDOW``. The test ``chirp_guard_saturate`` (commit ``e6772ee``) holds
the input low for 68,000 cycles with ``GUARD`` at 65,535, and with its Verilator coverage run and
one of ``random_chirp_s74`` added to the data the run reaches 1,106 of the 1,107 branches (99.9 %)
and 1,761 of the 1,860 bins. The bin was still not hit, since a read is forced only when it was
chosen with the credits at least the lag limit and the credits cannot fall before its accept, and
``random_chirp`` at seeds 74, 75, 76, 13 and 21 did not reach the other ways in. The test
``chirp_lock_wait`` (commit ``c281fba``) makes one: partial writes lock the patrol's next word while
the window is open, the patrol waits on the lock, ``WINDOW`` is then written to 1, which closes the
window, and the waited-on read is made below the lag limit and counted in ``SCRUB_FORCED``. With
its run added too the check passes with 1,762 of the 1,860 bins hit. ``sk_chirp`` and
``sk_scrub`` have every line and branch reached, and the lowest file is still ``sk_errlog_dec``
(98.9 % and 96.1 %). The run took 45 minutes beside the CI run.

Decoder comparison runs
~~~~~~~~~~~~~~~~~~~~~~~

The twelve decoder comparison tests (``dec_transient``, ``dec_permanent``, ``dec_valid_hold``,
``dec_sources``, ``dec_selftest`` and ``random_dec`` at every build), the seven self-test tests
(``dec_self_port``, ``dec_self_partial``, ``dec_self_patrol``, ``dec_self_exit``,
``dec_self_repair``, ``dec_self_writeback`` and ``dec_self_twice``), ``dec_self_repair_auto``
(an automatic repair retired with code 9) and ``nl_dec`` pass in both simulators. ``random_dec_b4`` first failed two register reads where the model had lost a word's
state to a race and still expected the last capture at the fast point. The model now lets an
event of unknown point match either point in the captures, and the test passes. In Verilator
coverage runs of ``dec_sources`` and ``dec_selftest`` every bin of ``cg_dec_fault`` and
``cg_dec_point`` was hit, each kind of disagreement exactly once for each source in
``dec_sources``.

The whole suite of the simulator of record and the unit benches (``make test`` without the
Verilator builds, 351 runs) passed on commit ``3669611``, with ``repair_pick_full`` reworked for
the new timing on the commit after it. The rework starts the hard-fault flood in a set cycle and
places the commands at its first hard faults, because the one-cycle shift of the decode left
lane 0 picked before its next hard fault, so that it never met a full holder. The reworked test
also passes on the design before the comparison stage.

Verilator runs
~~~~~~~~~~~~~~

The Verilator run of every listed top-level test given under Simulators was made on commit
``bdac0ed``, whose RTL is that of ``171ebef`` and whose testbench predates its three performance
changes. All 147 tests passed in 1 hour 57 minutes at a load average of 3 to 73.

Mutant runs
~~~~~~~~~~~

Before spare-row repair 80 rows were drawn, at least four a unit. Of these 77 were killed, 2 are
waived with their reasons and 1 (row 87) was proved equivalent in a run of its own, and none
survives. Row 74 was killed after the bank checker gained its clock check, row 96 was drawn when
the line of row 75 left the design, and row 95 is killed by ``make formal-top-single``, each in a
run of its own.

For spare-row repair 11 rows were drawn, for the repair unit (97 to 100), the spares of the bank
(101 to 104) and the bank, repair and hazard-table proofs (105, 106 and 107). In a run of their own,
which took 64 minutes with two jobs, all 11 were killed. Row 97 is killed by the cover points of
the repair proof, rows 98, 99, 100 and 106 by its assertions, rows 101, 102 and 105 by the bank
proof, rows 103 and 104 by ``repair_stuck_auto`` and row 107 by the hazard-table proof. Rows 41 and
90, whose lines a comment moved or realigned, were killed again.

For the duplicated decoder 6 rows were drawn, four in the lane comparator (112 to 115, against
``make formal-deccmp``, ``dec_self_port`` and ``dec_valid_hold``) and two in the decoder-fault log
(116 and 117, against ``dec_self_port``, ``dec_self_twice`` and ``nl_dec``). In a run of their own
with three jobs all 6 were killed. The same change moved the lines of four older rows: rows 40 and
91 in the scrubber, whose lines now take the fast beat's fault bit, and rows 39 and 50, whose lines
now repeat in their files, so that the script cannot follow them. They left the table, and rows
118 to 120 in the scrubber and 121 in the reorder buffer were drawn in their place, against the
same targets, and all four were killed.

For the chirp window 3 rows were drawn in ``sk_chirp`` (122 to 124, two in control logic), against
``make formal-chirp``, whose properties decide every output of the unit. In a run of their own all
3 were killed.


When the window's age function gave way to ``sk_oldest``, the line of row 36 left the design. The
row left the table, and row 129 was drawn in ``sk_oldest.v`` against the same crossbar target.
Rows 130 and 131 were drawn in ``sk_lowest.v`` against the RMW bench. Row 132 was written by hand
in the table's format, outside the drawn set and asked for by the tag check's review, because no operator of the list sets a single tag bit. It ORs the
spare-served mark into a port read's tag, which the tag checker's assertion that every requester
drives that mark low catches. In a run of their own with two jobs, all four were killed, row 132
by that assertion in ``random``. The rows of ``sk_xbar_win.v``, ``sk_rmw.v`` and ``sk_repair.v``
whose lines moved (6, 11 to 14, 33, 49, 61, 62, 98, 107 to 111) were run again. The waived rows 6
and 12 survived as before, and the rest were killed, the repair rows by the repair proof.

When the bank arbiter's own lowest-set-bit function gave way to ``sk_lowest``, the line of row 54
left the design. The row left the table, and row 133 was drawn in ``sk_xbar_wrr.v`` against the
same crossbar target. It was killed, and so were rows 129 to 131 and the arbiter's moved rows 37
and 51 to 53 in a run of their own; ``make formal-xbar`` and the crossbar bench (17 of 17) passed.

The equivalence flow with the SystemVerilog front end could not partition the RMW engine, because
of a multiple-driver report on a function argument. With the Verilog front end eqy partitions and
proves the engine (see Shared picks).

For the scrubber's chirp alignment 4 rows were drawn (125 to 128, two in control logic) from the
lines that name the alignment's signals, against ``mut-scrub-align``, which runs four patrol tests
and then five chirp tests. In a run of their own with two jobs all 4 were killed: rows 125 and 126
by ``patrol_late_urgent`` (the bench, and the checker's single-cycle late pulse), row 127 by the
checker's rule for new reads under alignment in ``chirp_retain_ramp``, and row 128 by the late
point of ``chirp_lag_default``. The same change moved the lines of rows 25, 38 and 118 to 120,
and all five were killed again.

Synthesis and timing
~~~~~~~~~~~~~~~~~~~~

Synthesis uses the ASAP7 slow-corner regular-threshold cells at 480 MHz with ``syn/sk_ecc.sdc``.
It is timed before layout, with an ideal clock and wires estimated from fan-out. Synthesis gives
the same netlist for the same RTL, so a repeated run repeats the figure. Runs of nearly the same
RTL differ by up to about 150 ps in worst slack, and the worst path moves between them, so no
margin is claimed below that spread.

Alone, the decoder has a worst stage slack at the slow corner of +887 ps at t = 2 and +634 ps at
t = 3 (``make synth-codec``), and the crossbar with its windows +381.4 ps (``make synth-xbar``).

With the duplicated decoder the default build first gave -132.9 ps at 11 endpoints on commit
``7a296df``, every one from ``apb_paddr`` through the register block's read decode into
``rg_rdata_q``, 26 logic levels, where the five decoder-fault registers had lengthened the test for
an offset that matches no register. The address windows of the correctable counters, the
hard-fault list, the injection unit and the remap entries are now decoded beside the offset case
and not in its default arm, which they never overlap, and the target gives +67.1 ps on commit
``885fe0f`` with no failing endpoint, the worst path in the injection unit. The synthesis summary
lists the flops of each decoder copy and of the checker's input registers and fails when a copy or
an input register is missing or merged. In the default build each lane's primary keeps 3,661 to
4,069 flops and its checker 3,525, because the checker's raw-word output is unused and its
registers are removed, and the 6 valid, 1,650 code and 102 fold flops of the checker's input
registers stand beside the primary's.

Before the duplicated decoder the default build (``make synth``) gave +54.2 ps on commit ``cdfaa5a`` with no failing endpoint,
and its layout estimate meets the clock by 53 ps. Its worst path runs from ``apb_paddr`` through
the read multiplexer of the register block into ``rg_rdata_q``. The same target gave +136.3 ps on
commit ``3f71400``, before the register block took its write enables from flops, with the worst
path in the error log's counters, a difference within the spread of runs given above.

The repair unit with the check of every request of a cycle at once missed the clock. It gave
-92.9 ps on commit ``63782a4`` and -67.0 ps at best (commit ``171ebef``), every failing endpoint in
its pending set, after four rounds of changes (the spare array's own copies of the access flags,
the bank record selected in the first check stage, the injection unit's registered address-fault
enable, and six versions of the check stages, none kept). The cause was the unit's structure:
each request was checked as if the earlier ones of its cycle had been applied, which needed the
rank of each free slot, the count of earlier candidates of a bank and forwarding between
requests. The unit now holds requests per lane and checks one a cycle, and its worst endpoint in
the default build has +263.7 ps (commit ``3f71400``). Before repair the target gave +129.7 ps.

The reduced build is synthesized with its units (ports, reorder buffers, crossbar, banks, power
controllers, scrubber, decoders, injection unit, RMW engine, repair unit, error log and register
block) kept as modules of their own, so that its netlist can be proved unit by unit, and that
netlist is laid out and simulated. With the rebuilt repair unit it gave -45.0 ps on commit
``453f051`` at 58 endpoints, every one from the port input ``apb_psel`` through the register
block's write enable into the injection unit's mask. The register block now forms every write
enable from flops set in the setup phase, so PWDATA is the only port input on the write paths,
and the target gave +178.0 ps on commit ``cdfaa5a`` with a layout estimate that meets the clock
by 9 ps (``make synth-pnr4``). With the duplicated decoder it gives +204.6 ps on commit
``885fe0f``, and both copies of every lane keep 3,981 flops in 15,576 cells. Before repair, on commit ``ba9ce21``, it gave +119.3 ps.

Layout
~~~~~~

The layout uses ``syn/pnr/config.mk`` and ``syn/pnr/sk_ecc.sdc`` with the stock flow.
``syn/pnr/pnr_report.py`` prints the corner figures, counts the nets of the final layout with two
or more connections and no wiring, and fails on a missing report or a missed target.

The layout of the chirp window, on commit ``27e90f3`` with a placement density of 0.40, gives a
setup slack of +4.5 ps at WC and +624.8 ps at BC and a hold slack of +35.2 ps at WC and +12.2 ps at
BC. It has no DRC or antenna violation, and none of its 636,641 nets is unwired. Cells and macros
take 101,360 um2 at 45 % utilization, and the power is 186 mW at WC and 262 mW at BC. The routed
netlist is proved equal to the synthesized one. Its synthesis gave +153.9 ps for the default build
and +95.6 ps for the reduced one, and the netlist tests passed 8 of 8 with ``nl_chirp`` among
them. Two layouts of commit ``abd7eb3``, the same design without the injection unit's fix of the
draw's region, came first. At the density of 0.45 the first failed setup at WC by 38.8 ps at
10 endpoints, all on the AXI input queues as before, and at 0.40 the second failed by 5.4 ps at
3 endpoints on the write and read inputs of ports 0 to 2. Both met hold, DRC, antenna and routing.
The density of ``syn/pnr/config.mk`` is now 0.40, and the layout of ``27e90f3`` was made with it
by ``make pnr-layout PLACE_DENSITY=0.40`` and ``make pnr-report`` in 306 s on four cores. The
setup margin at WC is thin, and the AXI input queues set it in every layout since the repair unit.

The layout of the duplicated decoder, on commit ``885fe0f`` with a placement density of 0.45,
gives a setup slack of +20.4 ps at WC and +770.1 ps at BC and a hold slack of +45.6 ps at WC and
+12.6 ps at BC. It has no DRC or antenna violation, and none of its 638,487 nets is unwired.
Cells and macros take 101,852 um2 at 45 % utilization, and the power is 184 mW at WC and 259 mW
at BC. The routed netlist is proved equal to the synthesized one. The first layout of that RTL,
at the density of 0.50, failed setup at WC by 25.8 ps at 10 endpoints, all on the AXI input
queues of ports 0 and 3, as the first layout of the repair unit had, and met hold, DRC, antenna
and routing. The second, made from the same synthesized netlist with
``make pnr-layout PLACE_DENSITY=0.45`` and ``make pnr-report`` in 624 s on four cores at a load
average of about 20, met every target, and the density of ``syn/pnr/config.mk`` is now 0.45. An
earlier layout of commit ``7a296df``, before the register block's read decode changed, met every
target at 0.50 with +105.9 ps of setup slack at WC.

The layout of commit ``f253ac3`` (the RTL of ``cdfaa5a``, with the rebuilt repair unit and the
register block's registered write enables) gave a setup slack of +15.4 ps at WC and +750.7 ps at
BC and a hold slack of +38.6 ps at WC and +13.3 ps at BC. It has no DRC or antenna violation, and
none of its 495,110 nets is unwired. Cells and macros take 82,603 um2 at 45 % utilization, and the
power is 166 mW at WC and 230 mW at BC. The routed netlist is proved equal to the synthesized one.

The first layout of that RTL, with the placement density of 0.60 that every earlier layout used,
failed setup at WC by 42.7 ps at 10 endpoints, all on AR input paths of port 0 into its burst
check and AR queue. The path from ``s_axi_arsize[1]`` ran through 14 hold buffers (about 550 ps)
before its logic, and the resizer reported that the rows were packed where 7,553 hold fixes wanted
their cells. Hold, DRC, antenna and routing were met. The second layout lowered the placement
density to 0.50 (``syn/pnr/config.mk``), which is a floorplan setting and leaves the clock, the
delays and every margin as they were, and met every target. The earlier layout of commit
``0731ff3`` (RTL of ``63782a4``) gave +126.3 ps and +666.3 ps of setup slack and +27.1 ps and
+7.6 ps of hold slack at WC and BC.

The first layout ran with ``make pnr``, the second from the same synthesized netlist with
``make pnr-layout PLACE_DENSITY=0.50`` and ``make pnr-report``, and the checks with
``make test-netlist``, ``make equiv-synth`` and ``make equiv-route``. The netlist tests and the
unit-by-unit check read only the synthesized netlist, so they ran beside the layout once
``make synth-pnr4`` had finished. At a load average of 20 to 48 on commit
``cdfaa5a`` the synthesis of the default build took 68 s, the second layout 11 minutes on five
cores, the netlist tests 286 s with two at a time, and the routed check 20 s.

The clock-tree stage of the layout inserts about 45,000 hold buffers for the port inputs and warns
that it could not repair every hold check within its 20 ps margin. The final layout meets hold at
both corners. The warning at every layout stage about the XOR2, XNOR2 and HAxp5 cells means that
the fast library gives each of them an extra arc with no condition from A and from B to Y (SN on
HAxp5), which the timer drops because the slow library it links against has no such arc, and the
cells' conditional arcs, whose tables that arc repeats, are in both libraries and are timed at both
corners.

Every layout before commit ``0731ff3`` left the AXI and APB inputs untimed. The layout constraints
selected those ports with a filter that the timer of the router does not know, which it reported
only as a warning, and it dropped both input delays of all 1,646 ports. Timed again with the
intended delays, the layout of commit ``63782a4`` failed hold by 389.8 ps at WC and 227.6 ps at BC
on port registers fed straight from inputs. The constraints now select the ports with the filter
that the timer knows and stop when none is found. The new layout meets every target with
5,300 um2 more cells and 33 ps less setup slack at WC than the untimed one. The layout figures of
earlier commits are not comparable.

Netlist tests
~~~~~~~~~~~~~

``make test-netlist`` runs seven tests on the synthesized netlist of the reduced build: smoke,
random, a flip of one flop of a configuration copy, reset from X and from a random start, command
repairs checked at the ports (``nl_repair``) and the comparator's self-test on a port read of a
clean and of a corrected word, a partial write and a patrol read, checked at the ports and
registers from the specification (``nl_dec``). The injection steps of ``nl_dec`` run with the
model and the bus-functional models paused, because without the bank-access monitor no model can
place a self-test. All 7 passed on commit ``885fe0f``. Before the duplicated decoder all 6 passed on commit ``cdfaa5a`` in 286 s
with two at a time, 210 s of them in the reset from a random start. On commit ``63782a4`` they
took 705 s. ``nl_chirp`` was added with the chirp-aligned patrol. It passed on the RTL of the
reduced build (``make test-netlist-rtl-nl_chirp``) and has not yet run on a netlist.

Equivalence
~~~~~~~~~~~

``make equiv-synth`` proves the synthesized netlist of the reduced build equal to the RTL unit by
unit. On commit ``885fe0f`` all 25 jobs were proved (exit 0), fewer than before because the
twelve decoder copies are one module, and ``make equiv-route`` proved the routed netlist of the
second layout above equal to the synthesized one in 20 s. Each of the 29 modules of 12 units in the netlist is checked against its RTL module with
the parameters of its instance, and the top with its units as black boxes. On commit ``cdfaa5a``
all 30 jobs were proved (exit 0), the rebuilt repair unit and the register block among them.
``make equiv-route`` proved the routed netlist of the layout above equal to the synthesized one
(exit 0) in 20 s.

The routed netlist is proved equal to the RTL only in these two steps, because the router writes a
flat netlist. Each job starts from a reset of four clocks with ``rst_n`` low, and registers need
not pair one to one. The references of the four AXI ports and the four reorder buffers hold x
constants, which the reference writer puts in the unused arm of a multiplexer that it builds from a
case statement or an if chain. Every job runs with the strict setting, in which the netlist must
agree whatever value the x takes, so the x reaches no output of those units. In the job of the top
the rule against pulses on clocks and resets found no partner for the last flop of the reset
synchronizer, so that job checks instead that every clock and clear of the netlist comes through
buffers, clock gates or a synchronizer.

The scrubber with ``cfg_chirp_align`` tied low was proved equal by eqy to the scrubber before the
alignment was added, at 16 data bits, t = 2 over GF(2^5), and with 4 banks of 8 rows and 16 banks
of 64 rows. Both designs were flattened and their partitions cut only at flops and ports, and every
partition (202 and 363) was proved with the SAT strategy at depth 2, in 46 s and 60 s. The
same run with the input tied high fails on the request, urgent, lock-wait and late flops, as it
should. The run compares against a former revision, so it is not a make target.

Elaboration warning
~~~~~~~~~~~~~~~~~~~

The synthesis lint (``make elab``) warns that the macro clock enable of each bank clocks a block
that reads registers of the same edge. The block is the depth-select register of ``sk_sram_1p``,
built only with more than 2,048 rows a bank, which reads the bank input register on the gated
macro clock. The warning is false for this structure. The lint takes the clock gate, a black box
there, for a clock made by the enable flop. The gate ANDs ``clk`` with a latch that holds the
enable while ``clk`` is high, so the gated edge is the edge of ``clk`` itself, and the bank input
register still holds its old value when the macro and the depth-select register sample it. In the
layout the path is a hold check against the gated clock. The reduced build, where the macros are
the only loads of that clock, meets hold at both corners.
