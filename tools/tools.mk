# Tool commands

# Executables
SIM := poppy
SYNTH := gatesyn
PNR := laypnr
EQUIV := eqcheck

# Simulate one seed
# $(1) file list, $(2) top, $(3) seed, $(4) plusargs, $(5) modules that start from random two-state values
sim_run = $(SIM) sim --threads $(SIM_THREADS) --build-threads $(SIM_THREADS) $(if $(filter 1,$(SIM_THREADS)),--repeat) --cache $(abspath $(BUILD))/sim_cache -f $(1) --top $(2) --seed $(3) $(4) \
  $(if $(strip $(5)),--two-state=random:$(3) $(foreach module,$(5),--two-state-module $(module)))

# Compile without running
# $(1) file list, $(2) top
sim_build = $(SIM) sim --lint-only -f $(1) --top $(2)

# Check drivers, loops and latches
# $(1) top, $(2) file list, $(3) parameters, $(4) trusted model files, $(5) black-box modules
elab_check = $(SYNTH) lint --top $(1) --rules chip --no-latches -f $(2) \
  $(foreach param,$(3),-G $(param)) \
  $(foreach file,$(4),--ours $(file)) \
  $(foreach module,$(5),--blackbox $(module))

# Reads that can pass the end of an array, warned of in the check's log
# The check shows 20 warnings of a code and then a note with the count of the
# rest, so the pattern matches the code and finds both.
ELAB_INDEX_PATTERN := \[SV-276\]

# Synthesize one top
# Settings reach the script through the environment (see tools/synth.tcl).
# A constraint that synthesis drops (SDC-002) or a register without a clock
# (SDC-003) fails the run, because the reports would time less than the SDC.
# $(1) output folder
synth_run = $(SYNTH) tools/synth.tcl 2>&1 | tee $(1)/synth.log; \
  if grep -E '\[SDC-00[23]\]' $(1)/synth.log; then \
    echo "ERROR: synthesis dropped constraints or left registers unclocked, see $(1)/synth.log" >&2; exit 1; \
  fi
