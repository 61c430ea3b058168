# Team tool settings; the rest of the build reaches the tools only through these variables
SIM_RUN := tools/sim_run.sh
ELAB_RUN := tools/elab_run.sh
SYNTH_RUN := tools/synth_run.sh
EQ_RUN := tools/eq_run.sh
export SIM_RUN
include tools/pnr.mk
