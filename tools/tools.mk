# simulator
# One build thread a run, because the runners start one run a core. Left to itself the simulator
# starts as many build threads as the machine has cores in every run.
SIM_RUN := poppy sim --threads 1 --build-threads 1 -f {filelist} {c_files} --top {top} --seed {seed} {extra} {plusargs}
SIM_BUILD := poppy sim --lint-only -f {filelist} {c_files} --top {top} {extra}
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}
SIM_GATE_RUN := poppy sim --threads 1 -nospecify -f {filelist} {c_files} --top {top} --seed {seed} {extra} {plusargs}
# Test limits count CPU time. Beside its one simulating thread Poppy keeps an output thread
# busy for most of a run whenever a core is free for it, so a run may use twice its listed
# seconds. The runners hold each run to one core, where the two threads take about the run's
# wall time together, and the factor stays as a margin.
SIM_CPU_SCALE := 2

# elaboration check, where a warning counts as a finding
ELAB_CHECK = mkdir -p build/elab; log=build/elab/$$(basename $(2) .f).log; status=0; \
  gatesyn lint --top $(1) --rules chip --no-latches -f $(2) > $$log 2>&1 || status=$$?; cat $$log; \
  if [ $$status -ne 0 ] || grep -q '^\(Warning\|ERROR\)' $$log; then exit 1; fi

# synthesis at the ASAP7 slow corner
SYNTH_THREADS ?= $(shell nproc)
SYNTH = mkdir -p $(3) && gatesyn tools/synth.tcl $(1) $(2) $(3) syn/mel_top.sdc $(SYNTH_THREADS) 2>&1 | tee $(3)/synth.log
