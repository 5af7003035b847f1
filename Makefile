SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
PYTHON ?= python3
export TMPDIR := /tmp

BUILD_JOBS ?= 0
LTO ?= 1

# Every concurrent assertion asks the Verilator runtime each cycle whether assertions are on,
# through an out-of-line call that took 40% of a top-level run. The fast code and the runtime
# are linked with LTO and a larger inline budget, so that the call folds to one load. Slow code
# is built without optimization to keep the build short.
INLINE := --param max-inline-insns-auto=100 --param inline-unit-growth=400 \
          --param large-function-growth=400
LTO_JOBS := $(if $(filter 0,$(BUILD_JOBS)),auto,$(BUILD_JOBS))
CXX_OPT := -O2 $(if $(filter 1,$(LTO)),-flto $(INLINE))
VFLAGS := --binary --timing --assert -j $(BUILD_JOBS) -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique -O3 \
          -MAKEFLAGS "OPT_FAST='$(CXX_OPT)' OPT_GLOBAL='$(CXX_OPT)'" \
          $(if $(filter 1,$(LTO)),-LDFLAGS "$(CXX_OPT) -flto=$(LTO_JOBS)")

UNITS := front ring sched fft of cstore out class
PNR_FFT := lh_fft_input $(addprefix lh_fft_pair_s,1 2 3 4 5) lh_fft_split lh_fft_isplit lh_fft_energy \
           lh_fft_glue
PNR_OF := lh_of_fetch lh_of_product lh_of_peak lh_of_refine lh_of_check lh_of_glue
PNR_BLOCKS := lh_front lh_class lh_out lh_cstore lh_ring lh_sched $(PNR_FFT) $(PNR_OF)
PNR_BLOCKS_R := lh_out lh_cstore lh_ring lh_sched
PNR_RUNS := $(PNR_BLOCKS) $(addsuffix _r,$(PNR_BLOCKS_R))
VARIANTS := c r

unit_dirs = $(if $(filter bch,$(1)),rtl/cstore/bch,$(if $(filter energy,$(1)),rtl/fft/energy,$(if $(filter cstore,$(1)),rtl/cstore/bch) $(if $(filter fft,$(1)),rtl/fft/energy) rtl/$(1)))
unit_sources = $(shell sed 's/^+incdir+.*//' rtl/lh_common.f) \
               $(foreach d,$(call unit_dirs,$(1)),$(wildcard $(d)/*_pkg.sv)) \
               $(foreach d,$(call unit_dirs,$(1)),$(filter-out %_pkg.sv,$(wildcard $(d)/*.sv)))

.PHONY: all lint test elab accept synth pnr $(addprefix pnr-,$(PNR_RUNS)) $(addprefix pnr-flow-,$(PNR_RUNS)) gate formal formal-sim coverage test-units test-model $(addprefix unit-,$(sort $(UNITS) bch energy class))
all: lint test elab

# LINT
lint:
	@for v in $(VARIANTS); do \
	  $(VERILATOR) --lint-only -Wall -Irtl/include rtl/lint/verilator.vlt \
	    -f rtl/lh_psd_$$v.f --top-module lh_psd_$$v || exit 1; \
	  slang -q -f rtl/lh_psd_$$v.f --top lh_psd_$$v || exit 1; \
	  echo "lint $$v: Verilator -Wall and slang clean"; \
	done

# ELABORATION
elab:
	@for v in $(VARIANTS); do BUILD=$(BUILD) syn/elab.sh $$v || exit 1; done

# SYNTHESIS
synth:
	@failed=0; for v in $(VARIANTS); do BUILD=$(abspath $(BUILD)) syn/synth.sh $$v || failed=1; done; \
	  exit $$failed

# LAYOUT
# Each block runs the OpenROAD flow on its own, so make -j3 pnr runs three at a time. The blocks
# whose logic differs in Linhares-PSD-R are built a second time as in -R, under their name with
# _r appended. lh_fft and lh_of are built as their submodules and the logic outside them (_glue),
# and the five stage pairs of the transform as flow variants _s1 to _s5.
pnr: $(addprefix pnr-flow-,$(PNR_RUNS))
	@$(PYTHON) pnr/figures.py $(abspath $(BUILD))/pnr $(PNR_RUNS)

$(addprefix pnr-,$(PNR_RUNS)): pnr-%: pnr-flow-%
	@$(PYTHON) pnr/figures.py $(abspath $(BUILD))/pnr $*

$(addprefix pnr-flow-,$(PNR_RUNS)): pnr-flow-%:
	@BUILD=$(abspath $(BUILD)) pnr/run.sh $*

# GATE-LEVEL TESTS
# The netlists of make synth, or those under GATE_SYNTH, which holds syn_c and syn_r.
GATE_SYNTH ?= $(BUILD)
GATE_JOBS ?= 2

gate:
	$(PYTHON) dv/gate/run_gate.py --synth $(abspath $(GATE_SYNTH)) --build $(BUILD)/gate \
	  --jobs $(GATE_JOBS) $(if $(VARIANT),--variants $(VARIANT))

# TESTS
test: test-units test-model test-top

test-units:
	@BUILD=$(BUILD) dv/tests/run_units.sh $(UNITS) bch energy

test-model:
	$(PYTHON) dv/model/test_model.py
	$(PYTHON) dv/model/lh_class_model.py --self-test

accept: accept-top

# A unit test is dv/unit/NAME/tb_NAME.sv. An optional prep.py writes its inputs into the build
# folder first, and an optional check.py reads what the simulation wrote there. The coverage
# data of a run is kept as coverage.dat only when the whole target passed.
$(addprefix unit-,$(sort $(UNITS) bch energy class)): unit-%:
	@mkdir -p $(BUILD)/unit_$*
	@rm -f $(BUILD)/unit_$*/coverage.dat $(BUILD)/unit_$*/coverage.part
	@$(VERILATOR) $(VFLAGS) $(COV_FLAGS) -Irtl/include --top-module tb_$* -Mdir $(BUILD)/unit_$*/obj \
	  $(call unit_sources,$*) $(wildcard dv/unit/$*/*.sv) -o ../sim > $(BUILD)/unit_$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit_$*/build.log; exit 1; }
	@if [ -f dv/unit/$*/prep.py ]; then $(PYTHON) dv/unit/$*/prep.py $(BUILD)/unit_$*; fi
	@cd $(BUILD)/unit_$* && ./sim +verilator+rand+reset+2 +verilator+seed+$(if $(SEED),$(SEED),1) \
	  +verilator+coverage+file+coverage.part > sim.log 2>&1 || { tail -40 sim.log; exit 1; }
	@if [ -f dv/unit/$*/check.py ]; then $(PYTHON) dv/unit/$*/check.py $(BUILD)/unit_$*; fi
	@if [ -f $(BUILD)/unit_$*/coverage.part ]; then \
	  mv $(BUILD)/unit_$*/coverage.part $(BUILD)/unit_$*/coverage.dat; fi
	@tail -3 $(BUILD)/unit_$*/sim.log

# FORMAL
# Every proof and its deliberate fault run in sby, then the same properties as concurrent
# assertions in a Verilator run of random traffic.
FORMAL_RTL := rtl/pkg/lh_pkg.sv rtl/prim/lh_tmr_copy.sv rtl/prim/lh_tmr_reg.sv rtl/prim/lh_fifo.sv \
              rtl/prim/lh_crc32.sv rtl/cstore/lh_cstore_arb.sv rtl/sched/lh_sched_queue.sv \
              rtl/sched/lh_sched_pass.sv rtl/sched/lh_sched_watchdog.sv rtl/out/lh_out_cfg.sv \
              rtl/out/lh_out_regs.sv rtl/out/lh_out_fmt.sv rtl/out/lh_out_axis.sv rtl/out/lh_out.sv
FORMAL_DV := $(wildcard dv/formal/*_props.sv) $(wildcard dv/formal/*_bind.sv) dv/formal/tb_formal.sv

formal:
	@BUILD=$(BUILD) dv/formal/run.sh
	@$(MAKE) --no-print-directory formal-sim BUILD=$(BUILD)

formal-sim:
	@mkdir -p $(BUILD)/formal_sim
	@$(VERILATOR) $(VFLAGS) -DLH_NO_ASSERT -Irtl/include --top-module tb_formal \
	  -Mdir $(BUILD)/formal_sim/obj $(FORMAL_RTL) $(FORMAL_DV) -o ../sim \
	  > $(BUILD)/formal_sim/build.log 2>&1 || { tail -40 $(BUILD)/formal_sim/build.log; exit 1; }
	@cd $(BUILD)/formal_sim && ./sim +verilator+rand+reset+2 +verilator+seed+1 > sim.log 2>&1 \
	  || { tail -20 sim.log; exit 1; }
	@grep "^tb_formal:" $(BUILD)/formal_sim/sim.log

# COVERAGE
# Every unit simulation of make test is built with line and user coverage and leaves its data
# in its own build folder. The counters slow the top-level simulation by about 60%, so
# make test-top runs without them, and make coverage runs a short set of top-level tests on a
# build of its own. Only runs whose data is missing or older than the RTL are run again.
COV_FLAGS := --coverage-line --coverage-user
COV_UNITS := front ring sched fft energy of cstore bch class out
COV_TOP := registers registers_r irq_status_bit1 dr12_first_cycle reset_in_flight saturated \
           reset_raw_record_r reload
COV_JOBS = $(or $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS))),1)

coverage:
	@BUILD=$(BUILD) JOBS=$(COV_JOBS) UNITS="$(COV_UNITS)" TOP_TESTS="$(COV_TOP)" \
	  dv/coverage/collect.sh; \
	  runs=$$?; BUILD=$(BUILD) $(PYTHON) dv/coverage/report.py && exit $$runs

-include dv/tests/top.mk
-include dv/mutants/mutants.mk
