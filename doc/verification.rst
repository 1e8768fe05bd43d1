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

The model watches the AXI ports and the APB bus. A monitor bound into the injection unit and the
crossbar (``dv/model/sk_model_mon.sv``) also gives it, cycle by cycle, the accesses accepted at
the banks (bank, requester, row, and for the RMW engine whether it writes), the port reads in the
bank output registers and the RMW engine's take of a stored fault. The specification leaves the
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
the one in which the lane's full output holds the decode, 12 cycles after the read's bank accept
(the lane input register is loaded 3 cycles after the accept and the decision register ``DEC_LAT``
= 8 cycles later). The microarchitecture gives the decode as no earlier than the accept plus 11,
counting the cycle in which the decision register is loaded, so 12 is the model's reading, and
``write_event_same_cycle`` sweeps a write over that cycle. Items wait until no read already
accepted at a bank can still bring an earlier one. The reads and writes of a partial write, and of
a stored fault, are timed by the RMW engine's accesses of the word while nothing else may use the
engine on it. Other items (patrol and exit-pass write-backs, partial writes of several ports in
flight on one word, a stored fault meeting a partial write) are known only to lie between their
port handshake and the cycle the model learns of them. An event at an address where such an item
may have met another in either order ends the model's hard-fault prediction for the rest of the
test, and the error log's bound checker then checks the hard-fault registers alone. A hard fault
decoded in cycle D is counted in D + 3 and entered in the list in D + 4, the microarchitecture's
cycles, so a write of ``HARD_COUNT``, ``HARD_CLEAR`` or ``STATUS.HARD_FAULT`` in cycle T keeps the
hard faults counted or entered in T or later. Every test ends
with a line that gives the events checked against the list, the hard faults among them and the
events given up, and says so when none was checked.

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
monitor on the engine's repair intake gives the hand-off.

The repair unit's bookkeeping (the checks of requests, the record of spares, the pending set, the
repair in flight, the results, ``REPAIR_DROPPED``, the list marks and ``STATUS.REPAIR_REFUSED``)
is kept as steps with cycles, taken in cycle order once no earlier step can still come. An
automatic request from a hard fault decoded in cycle D is checked in D + 5 with ``AUTO`` and the
injection lock as they stood in D + 4, a command written in access cycle T is checked in T + 2,
a hand-off counts in its cycle and a retirement in the cycle after the install write. These are
the microarchitecture's cycles, the model's reading of the specification's bounds. In one cycle
the retirement comes first, then the requests by source with the command last. A command and an
automatic request for one address checked within 8 cycles of each other are taken in either
order: the repair's trigger may be either, and the command's code 6 and ``REPAIR_REFUSED`` may or
may not be recorded.

A read of a repair register is checked once every step of its window has been taken, against
every value the register held from 3 cycles before the read's setup cycle (6 for ``REMAP`` and
``STATUS``, whose entry copy and parity bit may lag) to 1 cycle after it (3 for
``REPAIR_STATUS``). ``BUSY`` must read 1 while a repair is pending or in flight and after a
command until its result, may read 1 near a request's check stages, and must read 0 otherwise.
The ``REPAIRED`` and ``REFUSED`` marks of ``HARD_ADDR`` are checked where the list is settled and
no repair step is outstanding, and an entry made within a cycle of a result may carry either mark.

The model gives up the repair state for the rest of a test, or
until a reset, where an automatic
request may have come from a hard fault that it cannot place: an event whose repeat-address check
it gave up, a hard fault of an event at an unknown cycle (a patrol or exit-pass read), the patrol
running while ``AUTO`` is 1 and the injection unit is locked, or ``AUTO`` or the lock changing
within two cycles of a request's first stage. It counts each such case. Every test prints the
requests checked, the repairs installed, the repair register reads checked and not checked and
the times the repair state was given up, and the repair unit's bound checker covers what the
model gave up. The data and outcome of every read stay predicted, since installs are seen at the
banks, and so do ``REMAP`` and ``REMAP_PARITY``. The model also leaves out the order of a hand-off
and a request checked in the same cycle while the pending set is full, the macro copy of a
remapped row after an address fault on its write (an entry lost there afterwards makes the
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

Simulators
----------

The simulator of record runs every top-level test. Verilator runs the same testbench, because it
measures line and branch coverage. ``make test-top-verilator`` runs in Verilator every test of the
full and small builds (``TB_VL_WHOLE``) and the random and repair random tests of each sweep build,
147 tests from seven builds, and ``make coverage`` runs the same list with coverage on. CI sets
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
moved), a corner case is not hit in the run of its own test, a bin that no test hits has no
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
(``sk_errlog_chk``), and remap lookup hits by access kind (``sk_bank_chk``). Array bins are numbered from the first value of their range, so
``weight[0]`` of ``cg_err_weight`` is an error of weight 1.

``make coverage-ci`` is the subset for CI. It runs the 33 short top-level tests of ``COV_CI_TOP``
and the long run ``repair_dropped_saturate``, all of the small build, so one testbench build serves
them, and it needs neither the unit benches nor the galois vectors. They include every corner-case
test but ``hard_count_saturate``, and eight directed repair tests, the shortest set found that hits
the repair and spare-lookup bins of the directed repair tests, the full pending set and the
saturation of ``REPAIR_DROPPED`` among them. The subset is held to the same line, branch and
file targets. It lists the bins that it leaves unhit without checking their answers, fails on an
answer that matches a bin that it hits, and skips the corner cases of the tests that it leaves
out. The spare rows use the flop branch of the SRAM wrapper, so every build counts the wrapper's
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
line moves, and neither is a generate condition, which is decided from parameters.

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
crossbar and its windows, the bank's remap lookup, and the whole design. A proof passes only on a pass from the tool, and a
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
