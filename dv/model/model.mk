RUMUR_DIR := dv/model
RUMUR_BUILD := build/model
RUMUR_RUN := RUMUR_BUILD=$(RUMUR_BUILD) $(RUMUR_DIR)/run.sh
RUMUR_PIPE := RUMUR_DEADLOCK=off $(RUMUR_RUN) $(RUMUR_DIR)/pipe.m
# two reservations per source, and no port stops because at this size one port can hold every tracker
RETRY_TWO := PORT_LIMIT=2 TRACKERS=2 STOPPING_SOURCES=0

.PHONY: model
model:
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry pass RELEASE_DELAY=1
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry_release_delay 'cover "grant pick dropped" not hit' RELEASE_DELAY=1 STALE_PENDING=0
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry_event_grant deadlock LEVEL_GRANT=0 SOURCES=3 TRANSACTIONS=1 STOPPING_SOURCES=3
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry_no_skip "port over its tracker limit" SKIP_AT_LIMIT=0
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry_no_timeout deadlock RESERVATION_TIMEOUT=0
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry_no_release 'cover "release without a reservation" not hit' RESEND_RELEASE=0
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry_unordered_queue "grant with no retried request" ORDERED_QUEUE=0
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry_old_match "grant is in the slice" GENERATION_MATCH=0
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry_two 'cover "grant skips a port at its limit" not hit' $(RETRY_TWO) RELEASE_DELAY=1
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry_two_youngest "later reservation of its key" $(RETRY_TWO) OLDEST_MATCH=0
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry_two_no_rank "two trackers take one request" $(RETRY_TWO) RESERVATION_RANK=0
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry_two_no_rank_drop "misses a sent reservation of its key" $(RETRY_TWO) RANK_DROP=0
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry_two_unordered_grants "misses a sent reservation of its key" $(RETRY_TWO) GRANT_ORDER=0
	$(RUMUR_RUN) $(RUMUR_DIR)/retry.m retry_two_stale_flag "used after it was cleared" $(RETRY_TWO) FLAG_NEXT_STATE=0
	$(RUMUR_PIPE) pipe pass REQUESTS=5
	$(RUMUR_PIPE) pipe_proposed pass CHOSEN_WAY_WAIT=1 ORDER_AT_QUEUE=1 REQUESTS=5
	$(RUMUR_PIPE) pipe_no_busy "one tracker per reserved way" EXCLUDE_BUSY=0
	$(RUMUR_PIPE) pipe_no_hazard "no set holds a tag twice" SET_HAZARD=0
	$(RUMUR_PIPE) pipe_read_before_write_back "read returns the latest older write" READ_AFTER_VICTIM=0
	$(RUMUR_PIPE) pipe_write_back_order "line at rest holds its latest write" WRITE_AFTER_VICTIM=0
	$(RUMUR_PIPE) pipe_fill_before_victim_read "line at rest holds its latest write" VICTIM_READ_FIRST=0
	$(RUMUR_PIPE) pipe_open_park "set decides out of admission order" PARK_CLOSES_SET=0
	$(RUMUR_PIPE) pipe_fill_timing "misses three times" SCRIPTED=1
	$(RUMUR_PIPE) pipe_fill_timing_chosen_way pass SCRIPTED=1 CHOSEN_WAY_WAIT=1
	$(RUMUR_PIPE) pipe_port_stall "trackers drain" PORTS=2 PORT_LIMIT=2 PORT_STALL=1 REQUESTS=3 SET_OPERATIONS=0
	$(RUMUR_PIPE) pipe_port_stall_sweep "trackers drain" PORTS=2 PORT_LIMIT=2 PORT_STALL=1 REQUESTS=3
	$(RUMUR_PIPE) pipe_port_stall_order_at_queue pass PORTS=2 PORT_LIMIT=2 PORT_STALL=1 REQUESTS=3 ORDER_AT_QUEUE=1
