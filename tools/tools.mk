SIM_TOOL := poppy
SYNTH_TOOL := gatesyn

# simulator: compiles and runs in one call, keeping compiled images in a cache
# folder so that every test of a build after the first reuses the same image.
# A fault that trips an assertion on every cycle would otherwise log gigabytes
# before the watchdog, so the thousandth error ends the run.
SIM_RUN = $(SIM_TOOL) sim {files} --top {top} --seed {seed} --cache {cache} --stop-after-errors 1000 {options} {plusargs}
SIM_COMPILE = $(SIM_TOOL) sim --lint-only {files} --top {top}
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module rsy_top

ELAB = tools/elab.sh
SYNTH = tools/synth.sh

# the top is rsy_top unless ELAB_TOP, SYNTH_TOP or EQ_TOP names another
ELAB_DD = ELAB_TOP=rsy_dd_top tools/elab.sh
SYNTH_DD = SYNTH_TOP=rsy_dd_top tools/synth.sh

# gate-level simulation: the kit's cell models without their timing
GATE_SIM = $(SIM_TOOL) sim -nospecify --timescale 1ps/1ps --top $(1) --seed $(2)

EQCHECK = tools/eqcheck.sh
EQCHECK_DD = EQ_TOP=rsy_dd_top tools/eqcheck.sh
