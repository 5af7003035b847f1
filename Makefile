SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
PYTHON ?= python3
export TMPDIR ?= /tmp

VFLAGS := --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique -O2 -CFLAGS -O2
UNITS := front ring sched fft of cstore out

unit_sources = $(shell sed 's/^+incdir+.*//' rtl/lh_common.f) $(wildcard rtl/$(1)/*.sv)

.PHONY: all lint test elab accept units $(addprefix unit-,$(UNITS))
all: lint test elab

# UNIT TESTS
# A unit test is dv/unit/NAME/tb_NAME.sv. An optional prep.py writes its inputs into the build
# folder first, and an optional check.py reads what the simulation wrote there.
$(addprefix unit-,$(UNITS)): unit-%:
	@mkdir -p $(BUILD)/unit_$*
	$(VERILATOR) $(VFLAGS) -Irtl/include --top-module tb_$* -Mdir $(BUILD)/unit_$*/obj \
	  $(call unit_sources,$*) $(wildcard dv/unit/$*/*.sv) -o ../sim > $(BUILD)/unit_$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit_$*/build.log; exit 1; }
	@if [ -f dv/unit/$*/prep.py ]; then $(PYTHON) dv/unit/$*/prep.py $(BUILD)/unit_$*; fi
	cd $(BUILD)/unit_$* && ./sim +verilator+rand+reset+2 +verilator+seed+$(if $(SEED),$(SEED),1) > sim.log 2>&1 \
	  || { tail -40 sim.log; exit 1; }
	@if [ -f dv/unit/$*/check.py ]; then $(PYTHON) dv/unit/$*/check.py $(BUILD)/unit_$*; fi
	@tail -3 $(BUILD)/unit_$*/sim.log
