# simulator
# One build thread a run, because the runners start one run a core. Left to itself the simulator
# starts as many build threads as the machine has cores in every run.
# The status file's first line is "refused" when the design did not build.
SIM_RUN := poppy sim --threads 1 --build-threads 1 -f {filelist} {c_files} --top {top} --seed {seed} --status {status} {extra} {plusargs}
# The tests of a bench without C sources run as the rows of one batch, which builds once for all
# rows whose build options agree (a random start state is a build option). {lanes} holds one
# row a line, each SIM_ROW.
# The C sources of a bench are built once a run into a shared object, with the options that the
# simulator gives them when it builds them itself, and each run loads that object.
SIM_C_LIB := cc -O1 -w -fPIC -shared -o {lib} {c_files}
SIM_C_LOAD := -sv_lib {lib}
SIM_BATCH := poppy batch --plain --lanes {lanes} --out {out} -j {jobs} --threads 1 --build-threads 1 -f {filelist} --top {top}
SIM_ROW := --seed {seed} {extra} {plusargs}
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
