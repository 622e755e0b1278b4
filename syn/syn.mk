FLOW_HOME ?= /opt/orfs/flow
BLOCK ?= all
PNR_STAGE ?= floorplan

.PHONY: synth synth-pnr pnr gl_check boundary

synth:
	FLOW_HOME=$(FLOW_HOME) bash syn/synth.sh full

synth-pnr:
	FLOW_HOME=$(FLOW_HOME) bash syn/synth.sh pnr
	FLOW_HOME=$(FLOW_HOME) bash syn/synth.sh pnr dorl_ingress_axi
	FLOW_HOME=$(FLOW_HOME) bash syn/synth.sh pnr dorl_top axi
	python3 syn/cell_report.py --budget build/syn/pnr/stat.json build/syn/pnr-dorl_ingress_axi/stat.json \
		>build/syn/pnr/budget.txt
	cat build/syn/pnr/budget.txt
	FLOW_HOME=$(FLOW_HOME) bash syn/boundary.sh ring axi

pnr:
	FLOW_HOME=$(FLOW_HOME) bash syn/pnr.sh $(BLOCK) $(PNR_STAGE)

gl_check:
	FLOW_HOME=$(FLOW_HOME) bash syn/gl_check.sh

boundary:
	FLOW_HOME=$(FLOW_HOME) bash syn/boundary.sh $(BUILDS)
