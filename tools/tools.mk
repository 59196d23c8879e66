SIM_TOOL := poppy
SYNTH_TOOL := gatesyn

# simulator: compiles and runs in one call, keeping compiled images in a cache
# folder so that every test of a build after the first reuses the same image
SIM_RUN = $(SIM_TOOL) sim {files} --top {top} --seed {seed} --cache {cache} {options} {plusargs}
SIM_COMPILE = $(SIM_TOOL) sim --lint-only {files} --top {top}
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module rsy_top

ELAB = tools/elab.sh
SYNTH = tools/synth.sh
