# Checks of the Quakertown-DDRC block. `make ci` is what continuous integration runs.
PYTHON ?= python3
export TMPDIR ?= /tmp

# Every step sizes its jobs from the cores this process may use, which nproc reports under taskset too.
JOBS ?= $(shell nproc)

# numpy starts one BLAS thread per core in every simulator, and the tests do no linear algebra.
export OPENBLAS_NUM_THREADS ?= 1

.PHONY: ci lint elab test test-unit test-top coverage mutants formal model synth pnr pnr-summary gate gate-synth clean

# Free space in GB that a run needs in the file system of build/, from the peaks given in the README
CI_DISK_GB = 5
COVERAGE_DISK_GB = 2.5
MUTANTS_DISK_GB = 2

# Lint, elaboration and the proofs go first. The mutants then run beside the coverage run, on half as many jobs,
# so that they fill the cores the coverage run leaves idle while its model builds and while its last tests end.
# The coverage run also stands in for the mutants' runs of the unit killers on the unchanged design, and the last
# step checks that each of those killers passed in it.
ci:
	$(PYTHON) scripts/free_space.py $(CI_DISK_GB) "make ci"
	$(MAKE) --no-print-directory -j3 lint elab formal
	$(MAKE) --no-print-directory -j2 coverage mutants MUTANT_UNIT_BASES=coverage
	$(PYTHON) scripts/mutants.py bases build/coverage/times.xml

lint:
	bash scripts/lint.sh rtl/qdc_ddrc.f
	bash scripts/lint.sh rtl/qdc_ddrc_asap7.f

elab:
	yosys -q -s scripts/elab.ys

UNIT_TESTS = dv/qdc_tb/test_models.py \
	dv/unit/ecc/test_runner.py \
	dv/unit/queues/test_queues.py \
	dv/unit/regs/test_regs.py::test_regs_unit \
	dv/unit/regs/test_ram.py::test_ram_unit \
	dv/unit/tracker_smoke/test_tracker_smoke.py \
	dv/unit/acct_smoke/test_part_acct_smoke.py \
	dv/unit/acct/test_acct.py \
	dv/unit/timing/test_timing.py \
	dv/unit/tracker/test_tracker.py
TOP_TESTS = dv/test_runner.py

# C++ optimization of the Verilated models, given to the make that cocotb runs. At -O1 the top level runs as fast as
# at the default -Os and compiles in about a third of the CPU time.
MODEL_OPT = OPT_FAST=-O1 OPT_GLOBAL=-O1

# Unit benches and top-level tests share one pytest run, longest first after scripts/test_times.tsv, and a worker
# takes its next test only when it starts the one before. Test files are imported by path, because the top-level
# runner and the ECC bench's runner are both named test_runner.py.
PYTEST = MAKEFLAGS="$$MAKEFLAGS $(MODEL_OPT)" $(PYTHON) -m pytest -q -p no:cacheprovider --import-mode=importlib \
	-p scripts.longest_first --maxschedchunk 1

test:
	$(PYTEST) -n $(JOBS) $(UNIT_TESTS) $(TOP_TESTS)

test-unit:
	$(PYTEST) -n $(JOBS) $(UNIT_TESTS)

test-top:
	$(PYTEST) -n $(JOBS) $(TOP_TESTS)

# Line, branch and cover-property coverage of the RTL, built in build/coverage. Every unit bench and top-level test
# of `make test` runs here with the same checks.
COVERAGE_JOBS ?= $(JOBS)

# Stale results and coverage files are removed first, so that a test which no longer runs shows as a missing file.
# The report runs even when a test fails, and the target then fails. build/coverage/times.xml gives each test's
# time, from which `python3 scripts/longest_first.py build/coverage/times.xml` writes scripts/test_times.tsv.
coverage:
	$(PYTHON) scripts/free_space.py $(COVERAGE_DISK_GB) "make coverage"
	if [ -d build/coverage ]; then find build/coverage \( -name 'coverage*.dat' -o -name 'results*.xml' \) -delete; fi
	rm -f build/coverage/times.xml
	mkdir -p build/coverage
	status=0; \
	QDC_COVERAGE=1 $(PYTEST) -n $(COVERAGE_JOBS) -o junit_duration_report=call --junitxml=build/coverage/times.xml \
		$(UNIT_TESTS) $(TOP_TESTS) || status=1; \
	$(PYTHON) scripts/coverage.py || status=1; \
	exit $$status

.PHONY: coverage-report relocate formal

# Merges and reports the coverage files of an earlier run
coverage-report:
	$(PYTHON) scripts/coverage.py

# Moves table rows to the lines where their text now stands, after RTL edits
relocate:
	$(PYTHON) scripts/mutants.py relocate

# Mutants run at once, half as many as there are cores (two to four) unless MUTANT_JOBS says. A top-level mutant builds its
# simulator on its share of the cores.
mutants:
	$(PYTHON) scripts/free_space.py $(MUTANTS_DISK_GB) "make mutants"
	$(PYTHON) scripts/mutants.py run $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS)) \
		$(if $(MUTANT_UNIT_BASES),--unit-bases $(MUTANT_UNIT_BASES))

# SymbiYosys proofs in formal/, one sby task and one line per property. FORMAL_PROPERTIES
# names the properties to run, all of them when empty.
FORMAL_JOBS ?= $(JOBS)
formal:
	$(PYTHON) formal/run_formal.py --jobs $(FORMAL_JOBS) $(FORMAL_PROPERTIES)

model:
	$(MAKE) -C model BUILD=$(CURDIR)/build/model model counterexamples

# One unit alone with TOP=<module>; the whole design by default.
TOP ?= qdc_ddrc
synth:
	bash syn/synth.sh $(TOP)

# LAYOUT
# One layout run per unit at the reduced sizes, outside CI. The scheduler, timing checker, queues, accounting unit
# and front end go first because they hold the deepest paths. The scheduler (about 72,000 cells reduced), the timing
# checker and the accounting unit are too large for one run, so their parts are laid out. PNR_UNITS picks others.
PNR_UNITS ?= qdc_sched_select qdc_sched_pick qdc_sched_bank qdc_read_queue qdc_write_queue qdc_axi_frontend \
	qdc_bank_machine qdc_rank_timer qdc_bus_timer qdc_part_order \
	qdc_refresh qdc_rh_tracker qdc_ecc_enc qdc_ecc_dec qdc_phy_if qdc_scrub qdc_ecc_log qdc_perf_counters qdc_regs
PNR_SIZE ?= reduced
PNR_RUNS = $(addsuffix _$(PNR_SIZE),$(PNR_UNITS))

pnr:
	mkdir -p build; status=0; \
	for unit in $(PNR_UNITS); do \
		bash syn/pnr.sh $$unit $(PNR_SIZE) > build/pnr_$${unit}_$(PNR_SIZE).log 2>&1 || status=1; \
	done; \
	$(PYTHON) syn/pnr_summary.py $(PNR_RUNS) || status=1; \
	exit $$status

pnr-summary:
	$(PYTHON) syn/pnr_summary.py $(PNR_RUNS)

# GATE LEVEL
# The reduced-size top level is synthesized and its netlist simulated on Icarus, outside CI. Modules down to 100
# gate equivalents keep their hierarchy here, which cuts the timing checker's mapping time about threefold.
GATE_NETLIST = build/synth/results/qdc_ddrc_reduced/1_2_yosys.v

$(GATE_NETLIST): $(wildcard rtl/*.sv rtl/asap7/*.sv) syn/config.mk
	QDC_REDUCED=1 SYNTH_MINIMUM_KEEP_SIZE=100 bash syn/synth.sh qdc_ddrc

gate-synth: $(GATE_NETLIST)

# A netlist named by QDC_GATE_NETLIST is simulated as it is, with no synthesis first.
gate: $(if $(QDC_GATE_NETLIST),,$(GATE_NETLIST))
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/gate/test_gate.py

clean:
	rm -rf build
