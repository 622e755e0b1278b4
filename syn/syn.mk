FLOW_HOME ?= /opt/orfs/flow

.PHONY: synth synth-pnr pnr gl_check

synth:
	FLOW_HOME=$(FLOW_HOME) bash syn/synth.sh full

synth-pnr:
	FLOW_HOME=$(FLOW_HOME) bash syn/synth.sh pnr

pnr:
	FLOW_HOME=$(FLOW_HOME) bash syn/pnr.sh

gl_check:
	FLOW_HOME=$(FLOW_HOME) bash syn/gl_check.sh
