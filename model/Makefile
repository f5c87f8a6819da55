BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= gcc
CFLAGS ?= -O2 -mcx16
TIMEOUT ?= 300

FABRIC := bl2_fabric.m
PIPE := bl2_pipe.m

# Settings per run, as replacements of the constant lines in the source
FABRIC2_SET := DIE_COUNT=2 FETCH_LIMIT=0 STORE_LIMIT=0 VICTIM_LIMIT=0
FABRIC3_SET := DIE_COUNT=3 FETCH_LIMIT=3 STORE_LIMIT=1 VICTIM_LIMIT=1

# Runs that restore a rule of the architecture as first written and must fail
ORIGINAL_FABRIC := combine_rank castout_own castout_snoop snoop_timeout fv_local
ORIGINAL_PIPE := data_bank list_tail

.PHONY: all fabric2 fabric3 pipe original clean

all:
	@status=0; \
	$(MAKE) --no-print-directory fabric2 || status=1; \
	$(MAKE) --no-print-directory fabric3 || status=1; \
	$(MAKE) --no-print-directory pipe || status=1; \
	exit $$status

# $(1) run name, $(2) source, $(3) settings, $(4) patch or empty, $(5) rumur options,
# $(6) "pass" when the run must find no error, "fail" when it must find one
define check
	@mkdir -p $(BUILD)
	@command -v $(RUMUR) >/dev/null || { echo "$(1) FAIL rumur not found"; exit 1; }
	@cp $(2) $(BUILD)/$(1).m
	@for kv in $(3); do \
	  key=$${kv%%=*}; value=$${kv#*=}; \
	  grep -q "^  $$key: " $(BUILD)/$(1).m || { echo "$(1) FAIL no constant $$key"; exit 1; }; \
	  sed -i "s/^  $$key: [0-9]*;/  $$key: $$value;/" $(BUILD)/$(1).m; \
	done
	@if [ -n "$(4)" ]; then \
	  sed -f $(4) $(BUILD)/$(1).m > $(BUILD)/$(1).patched; \
	  if cmp -s $(BUILD)/$(1).m $(BUILD)/$(1).patched; then echo "$(1) FAIL $(4) changed nothing"; exit 1; fi; \
	  mv $(BUILD)/$(1).patched $(BUILD)/$(1).m; \
	fi
	@$(RUMUR) $(5) --output $(BUILD)/$(1).c $(BUILD)/$(1).m > $(BUILD)/$(1).gen.log 2>&1 || { echo "$(1) FAIL rumur rejected the model"; exit 1; }
	@$(CC) $(CFLAGS) -o $(BUILD)/$(1) $(BUILD)/$(1).c -lpthread > $(BUILD)/$(1).cc.log 2>&1 || { echo "$(1) FAIL compile"; exit 1; }
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $(BUILD)/$(1) > $(BUILD)/$(1).log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $(BUILD)/$(1).log | tail -1); \
	problem=$$(grep -A2 'error trace for' $(BUILD)/$(1).log | sed -n '3p' | sed 's/^[[:space:]]*//'); \
	if [ $$rc -eq 124 ]; then verdict=unfinished; \
	elif [ $$rc -eq 0 ] && grep -q 'No error found' $(BUILD)/$(1).log && [ -n "$$states" ]; then verdict=clean; \
	elif [ -n "$$problem" ]; then verdict=violation; \
	else verdict=unparsed; fi; \
	if [ "$(6)" = pass ] && [ $$verdict = clean ]; then \
	  echo "$(1) PASS $$states states in $$secs s"; \
	elif [ "$(6)" = fail ] && [ $$verdict = violation ]; then \
	  echo "$(1) PASS violation found as expected: $$problem ($$secs s)"; \
	else \
	  echo "$(1) FAIL $$verdict $$problem ($$secs s, log $(BUILD)/$(1).log)"; exit 1; \
	fi
endef

fabric2:
	$(call check,fabric2,$(FABRIC),$(FABRIC2_SET),,--deadlock-detection stuck,pass)

fabric3:
	$(call check,fabric3,$(FABRIC),$(FABRIC3_SET),,--deadlock-detection stuck,pass)

pipe:
	$(call check,pipe,$(PIPE),,,,pass)

original:
	@status=0; \
	for name in $(ORIGINAL_FABRIC); do \
	  $(MAKE) --no-print-directory original-fabric NAME=$$name || status=1; \
	done; \
	for name in $(ORIGINAL_PIPE); do \
	  $(MAKE) --no-print-directory original-pipe NAME=$$name || status=1; \
	done; \
	exit $$status

.PHONY: original-fabric original-pipe
original-fabric:
	$(call check,original_$(NAME),$(FABRIC),$(FABRIC3_SET),original/$(NAME).sed,--deadlock-detection stuck,fail)

original-pipe:
	$(call check,original_$(NAME),$(PIPE),,original/$(NAME).sed,,fail)

clean:
	rm -rf $(BUILD)
