# SIMULATOR
# Placeholders in braces are filled in per run by the test and mutant runners.
# --build-threads 1 keeps a run on one core. Without it a run with
# --threads 1 still took about two cores, and a third more processor time.
# --check stays at its default. Its help does not say which checks "off"
# drops, and a small test with assertions, unique case and out-of-range
# reads showed no difference, so we could not show that no check is lost.
SIM_RUN = poppy sim --threads 1 --build-threads 1 -f {filelist} --top {top} --seed {seed} +seed={seed} {plusargs}
SIM_CHECK = poppy sim --lint-only -f {filelist} --top {top}

# ELABORATION CHECK
# Macro models are read as trusted files and kept as black boxes. The lint
# only warns of a read that can pass the end of an array (SV-276), which
# simulates as x and builds as any value, so the wrapper fails the check on it.
ELAB_FAIL = SV-276
ELAB_CHECK = tools/elab_check.sh "$(ELAB_FAIL)" gatesyn lint --rules chip --no-latches --portable
ELAB_MACROS = $(foreach file,$(MACRO_MODELS),--ours $(file)) $(foreach name,$(MACRO_NAMES),--blackbox $(name))

# SYNTHESIS
SYNTH = tools/synth.sh

# TOOLS THAT CI NEEDS
CI_TOOLS = poppy gatesyn
ALL_TOOLS = gatesyn laypnr poppy eqcheck

# LAYOUT
# The stock flow runs with the router in place of openroad.
PNR_EXE = $(shell command -v laypnr)
EQUIV = tools/equiv.sh
GLS_SIM = poppy sim --threads 1 --build-threads 1 -nospecify --seed 1 +seed=1
# The port clock of the layout SDC follows the tree by a command of laypnr's
# own, so its part of the hook before the clock tree stays here.
PNR_TOOL_PRE_CTS = $(abspath tools/pnr_port_clock.tcl)
