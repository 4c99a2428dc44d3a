SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := test

include tools/tools.mk
include tools/pnr.mk

# the macro build is checked with the macro models, which live with the testbench
BUILDS := rtl/mel.f rtl/mel_p4.f rtl/mel_p16.f rtl/mel_c256.f rtl/mel_j4.f rtl/mel_j32.f dv/models/asap7/mel_asap7_sim.f
# Verilator lints the shipped builds, the default one and the macro build that synthesis reads.
# The test builds differ only in their sizes, and slang and the elaboration check cover them.
SHIPPED_BUILDS := rtl/mel.f dv/models/asap7/mel_asap7_sim.f
TOP := mel_top
SLANG := slang -q -Werror
BUILD_NAMES := $(basename $(notdir $(BUILDS)))
LINT_BUILDS := $(addprefix lint-,$(BUILD_NAMES))
ELAB_BUILDS := $(addprefix elab-,$(BUILD_NAMES))
build_list = $(filter %/$(1).f,$(BUILDS))
FILELIST ?= rtl/mel_asap7.f
JOBS ?= $(shell nproc)
TESTS ?=
UNIT ?=
# a record of make coverage or make coverage-ci, whose tests make test then takes from it
COVERED ?=
PROOFS ?=
PYTHON ?= python3
PNR_UNITS ?= mel_rst_sync mel_fp_fma mel_fp_mul mel_fp_add mel_array_cell mel_array_tree mel_array_slice mel_array mel_norm_recip mel_norm_slice mel_norm mel_csr mel_err mel_wr mel_rd mel_ctx mel_sched_jobs mel_sched_pages mel_sched_copy mel_sched mel_prof mel_fmap_lane mel_fmap_fetch mel_fmap mel_sbuf
PNR_FILELIST ?= $(firstword $(wildcard rtl/mel_asap7.f) rtl/mel.f)
# a unit laid out at a reduced size names its own file list as PNR_FILELIST_<unit>
PNR_FILELIST_mel_ctx := syn/pnr/mel_c256_j4.f
PNR_FILELIST_mel_sched := syn/pnr/mel_c256_j4.f
PNR_FILELIST_mel_sched_jobs := syn/pnr/mel_c256_j4.f
PNR_FILELIST_mel_sbuf := syn/pnr/mel_p2.f
# mel_array, mel_fmap and mel_norm are laid out with stand-ins for their product modules, which
# are laid out alone
PNR_FILELIST_mel_array := syn/pnr/mel_array_shell.f
PNR_FILELIST_mel_fmap := syn/pnr/mel_fmap_shell.f
PNR_FILELIST_mel_norm := syn/pnr/mel_norm_shell.f
PNR_SOURCES := $(wildcard syn/pnr/*.sv)
PNR_TARGETS := $(addprefix pnr-,$(or $(UNIT),$(PNR_UNITS)))
GATE_TOP ?= mel_top
GATE_TESTS ?= decode_d128_h1
GATE_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
MACRO_MODELS := $(sort $(wildcard dv/models/asap7/*.sv))
GATE_MODELS := $(sort $(wildcard $(GATE_CELLS)/*RVT*.v)) $(GATE_CELLS)/empty.v $(MACRO_MODELS)

RUNNER := $(PYTHON) dv/run_tests.py --sim '$(SIM_RUN)' --batch '$(SIM_BATCH)' --row '$(SIM_ROW)' --c-lib '$(SIM_C_LIB)' --c-load '$(SIM_C_LOAD)' --random-init '$(SIM_RANDOM_INIT)' --cpu-scale $(SIM_CPU_SCALE) --jobs $(JOBS)

.PHONY: lint lint-dv $(LINT_BUILDS) elab $(ELAB_BUILDS) test test-unit targets mutants model synth synth-unit coverage coverage-ci formal formal-deep pnr $(PNR_TARGETS) gates clean

lint: $(LINT_BUILDS) lint-dv

$(LINT_BUILDS): lint-%:
	@echo "lint $(call build_list,$*)"
	@mkdir -p build/lint
	@$(SLANG) --top $(TOP) -f $(call build_list,$*)
	@$(if $(filter $(SHIPPED_BUILDS),$(call build_list,$*)),verilator --lint-only -Wall --top-module $(TOP) -Mdir build/lint/$* dv/verilator.vlt -f $(call build_list,$*),true)

# The test builds and proof harnesses under dv, each read as its tests or proof read it. A file
# under dv that none of them reads is a failure.
lint-dv:
	@$(PYTHON) dv/lint.py --slang '$(SLANG)' --jobs $(JOBS)

test:
	$(RUNNER) --tests '$(TESTS)' $(if $(COVERED),--covered '$(COVERED)')

targets:
	$(RUNNER) --list dv/tb/targets.list --out build/targets --tests '$(TESTS)'

test-unit:
	@test -n "$(UNIT)" || { echo "test-unit needs UNIT=name"; exit 1; }
	$(RUNNER) --unit '$(UNIT)' --tests '$(TESTS)'

elab: $(ELAB_BUILDS)

$(ELAB_BUILDS): elab-%:
	@echo "elab $(call build_list,$*)"
	@$(call ELAB_CHECK,$(TOP),$(call build_list,$*))

mutants:
	$(PYTHON) dv/mutants/run.py --sim '$(SIM_RUN)' --batch '$(SIM_BATCH)' --row '$(SIM_ROW)' --c-lib '$(SIM_C_LIB)' --c-load '$(SIM_C_LOAD)' --random-init '$(SIM_RANDOM_INIT)' \
	  --cpu-scale $(SIM_CPU_SCALE) --jobs $(JOBS)

model:
	@command -v rumur >/dev/null || { apt-get update && apt-get install -y rumur; }
	@models=$$(ls dv/protocol/*.m 2>/dev/null) || { echo "no models in dv/protocol"; exit 1; }; \
	mkdir -p build/model; \
	failed=""; \
	for model in $$models; do \
	  name=$$(basename $$model .m); \
	  echo "model $$name"; \
	  rm -f build/model/$$name.log; \
	  rumur --threads 2 --output build/model/$$name.c $$model \
	    && cc -std=c11 -O2 -mcx16 -o build/model/$$name build/model/$$name.c -lpthread \
	    && timeout 300 build/model/$$name > build/model/$$name.log 2>&1; \
	  status=$$?; \
	  grep -E 'cover|error|No error|states,' build/model/$$name.log; \
	  test $$status -eq 0 || { echo "model $$name failed with status $$status"; failed="$$failed $$name"; }; \
	done; \
	test -z "$$failed" || { echo "failed models:$$failed"; exit 1; }

synth:
	$(call SYNTH,mel_top,rtl/mel_asap7.f,build/synth/mel_top)

synth-unit:
	@test -n "$(filter-out mel_top,$(TOP))" || { echo "synth-unit needs TOP=unit"; exit 1; }
	$(call SYNTH,$(TOP),$(FILELIST),build/synth/$(TOP))

# RESUME=1 keeps the tests that passed in the last run on the same binary
coverage:
	$(PYTHON) dv/coverage/coverage.py --jobs $(JOBS) --tests '$(TESTS)' $(if $(RESUME),--resume)

# Every unit test. The formal twins and the top-level tests that ran here before hit no point
# that the unit tests miss, and mel_top.sv holds only instances and wiring, which carry none.
coverage-ci:
	$(PYTHON) dv/coverage/coverage.py --jobs $(JOBS) --compile-jobs $(JOBS) --tests '^(?!formal_)' --kinds unit \
	  --wiring rtl/mel_top.sv

formal:
	$(PYTHON) dv/formal/run_formal.py --jobs $(JOBS) --only '$(PROOFS)'

# the long runs, outside CI
formal-deep:
	$(PYTHON) dv/formal/run_formal.py --jobs $(JOBS) --deep --timeout 10800 --only '$(PROOFS)'

pnr: $(PNR_TARGETS)

$(PNR_TARGETS): pnr-%:
	@echo "pnr $*"
	@rm -rf build/pnr/$*
	@$(call PNR_SYNTH,$*,$(or $(PNR_FILELIST_$*),$(PNR_FILELIST)),build/pnr/$*,syn/pnr/constraint.sdc,$(PNR_SOURCES))
	@$(call PNR_FLOW,$*,build/pnr/$*,syn/pnr/config.mk,syn/pnr/constraint.sdc)
	@$(PYTHON) syn/pnr/check_reports.py build/pnr/$*
	@$(call PNR_EQUIV,$*,$(or $(PNR_FILELIST_$*),$(PNR_FILELIST)),build/pnr/$*,$(PNR_SOURCES))

gates:
	$(call SYNTH,$(GATE_TOP),rtl/mel_asap7.f,build/gates/$(GATE_TOP))
	$(PYTHON) dv/gate/gate_list.py --netlist build/gates/$(GATE_TOP)/$(GATE_TOP).v --models $(GATE_MODELS) \
	  --tests $(GATE_TESTS) --reset-check dv/gate/$(GATE_TOP)_reset.f --out build/gates/$(GATE_TOP)
	$(PYTHON) dv/run_tests.py --sim '$(SIM_GATE_RUN)' --cpu-scale $(SIM_CPU_SCALE) --jobs $(JOBS) \
	  --list build/gates/$(GATE_TOP)/tests.list \
	  --out build/gates/$(GATE_TOP)/run

clean:
	rm -rf build
