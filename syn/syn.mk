FLOW_HOME ?= /opt/orfs/flow
BLOCK ?= all
PNR_STAGE ?= finish

# worst setup slack that every synthesis run must keep (ps)
SYN_MARGIN := 150

# The ingress blocks of syn/config.mk and the hash are also timed alone at the full size, where
# their port counts and slice fields are widest. Each word is the block and its build.
SYN_FRONT := $(shell sed -n 's/^block\.\(dorl_ingress_[a-z_]*\|dorl_hash\) := [a-z_]* \([a-z]*\).*/\1:\2/p' \
	syn/config.mk)
SYN_FULL_RUNS := full full-dorl_slice full-axi $(foreach unit,$(SYN_FRONT),full-$(firstword $(subst :, ,$(unit))))
SYN_PNR_RUNS := pnr pnr-dorl_ingress_axi pnr-axi

.PHONY: synth synth-pnr pnr gl_check boundary

synth:
	@test -n "$(filter dorl_ingress_%,$(SYN_FRONT))" && test -n "$(filter dorl_hash:%,$(SYN_FRONT))" || \
		{ echo "synth: no ingress or hash block in syn/config.mk"; exit 1; }
	FLOW_HOME=$(FLOW_HOME) bash syn/synth.sh full
	FLOW_HOME=$(FLOW_HOME) bash syn/synth.sh full dorl_top axi
	for unit in $(SYN_FRONT); do \
		FLOW_HOME=$(FLOW_HOME) bash syn/synth.sh full $${unit%:*} $${unit#*:} || exit 1; \
	done
	status=0; \
	python3 syn/timing_report.py --margin $(SYN_MARGIN) $(addprefix build/syn/,$(SYN_FULL_RUNS)) \
		>build/syn/full/slack.txt || status=1; \
	cat build/syn/full/slack.txt; \
	exit $$status

# the slack table and the boundary check both run, and either fails the target
synth-pnr:
	FLOW_HOME=$(FLOW_HOME) bash syn/synth.sh pnr
	FLOW_HOME=$(FLOW_HOME) bash syn/synth.sh pnr dorl_ingress_axi
	FLOW_HOME=$(FLOW_HOME) bash syn/synth.sh pnr dorl_top axi
	python3 syn/cell_report.py --budget build/syn/pnr/stat.json build/syn/pnr-dorl_ingress_axi/stat.json \
		>build/syn/pnr/budget.txt
	cat build/syn/pnr/budget.txt
	status=0; \
	python3 syn/timing_report.py --margin $(SYN_MARGIN) $(addprefix build/syn/,$(SYN_PNR_RUNS)) \
		>build/syn/pnr/slack.txt || status=1; \
	cat build/syn/pnr/slack.txt; \
	FLOW_HOME=$(FLOW_HOME) bash syn/boundary.sh ring axi || status=1; \
	exit $$status

pnr:
	FLOW_HOME=$(FLOW_HOME) bash syn/pnr.sh $(BLOCK) $(PNR_STAGE)

gl_check:
	FLOW_HOME=$(FLOW_HOME) bash syn/gl_check.sh

boundary:
	FLOW_HOME=$(FLOW_HOME) bash syn/boundary.sh $(BUILDS)
