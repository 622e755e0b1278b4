.PHONY: formal

formal:
	bash dv/formal/run.sh
