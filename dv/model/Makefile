SHELL := /bin/bash

MODEL_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD ?= $(abspath $(MODEL_DIR)/../../build)
OUT := $(BUILD)/model

RUMUR ?= rumur
THREADS ?= 0
RUMUR_FLAGS := --deadlock-detection stuck --threads $(THREADS)
CC := gcc
CFLAGS := -O2 -mcx16
TIME_LIMIT ?= 300

MODELS := bnt_msg bnt_msg_noreset bnt_pipe bnt_feed_chan bnt_feed_pipe bnt_gate_life bnt_gate_pipe

.PHONY: all clean
.SECONDARY:

all: $(MODELS:%=$(OUT)/%)
	@status=0; \
	for model in $(MODELS); do \
	  log=$(OUT)/$$model.log; \
	  start=$$(date +%s); \
	  timeout $(TIME_LIMIT) $(OUT)/$$model > $$log 2>&1; \
	  rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $$log | tail -1 | awk '{print $$1}'); \
	  if [ $$rc -eq 0 ] && grep -q 'No error found' $$log; then \
	    echo "$$model: pass, $${states} states, $${seconds} s"; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "$$model: FAIL, not finished within $(TIME_LIMIT) s (log $$log)"; status=1; \
	  else \
	    echo "$$model: FAIL, exit $$rc (log $$log)"; \
	    grep -m 3 -E 'failed|deadlock|error' $$log; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

$(OUT):
	mkdir -p $@

$(OUT)/%.c: $(MODEL_DIR)/%.m | $(OUT)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

# the message model without its reset step, for the liveness and deadlock checks
$(OUT)/bnt_msg_noreset.m: $(MODEL_DIR)/bnt_msg.m | $(OUT)
	sed 's/^  RESET_STEP: true;$$/  RESET_STEP: false;/' $< > $@
	grep -q '^  RESET_STEP: false;$$' $@

$(OUT)/bnt_msg_noreset.c: $(OUT)/bnt_msg_noreset.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(OUT)/%: $(OUT)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

clean:
	rm -rf $(OUT)
