# Tool bindings for the Makefile: simulation and elaboration commands
MCH_SIM := tools/sim.sh
MCH_ELAB := tools/elab.sh
