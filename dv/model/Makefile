# Protocol models, checked with rumur. Each configuration sets constants of a model.

OUT    ?= ../../build/model
CFLAGS := -O2 -mcx16 -std=c11 -pthread
# The verifier's thread count is fixed when rumur generates it, not when it runs.
# Unpacked states cost memory but more than halved the time of retry_recreate.
THREADS ?= $(shell nproc)

# name  model  constant=value ...
# pipe_loss keeps one QP so that it ends within the limit. Forwarding between
# QPs is checked by pipe_base, and the hole fields travel with the context.
CONFIGS := \
  retry_base:jsl_retry \
  retry_credit:jsl_retry:MWIN=1 \
  retry_recreate:jsl_retry:MWIN=1:RECREATE=true \
  retry_fail:jsl_retry:FAIL=true \
  retry_merge:jsl_retry:MERGE=true:LATE=true \
  retry_merge_credit:jsl_retry:MWIN=1:MERGE=true:LATE=true \
  retry_merge_recreate:jsl_retry:MWIN=1:RECREATE=true:MERGE=true:LATE=true \
  retry_merge_fail:jsl_retry:FAIL=true:MERGE=true:LATE=true \
  retry_merge_forge:jsl_retry:MERGE=true:LATE=true:FORGE=true \
  retry_merge_forge_recreate:jsl_retry:MWIN=1:RECREATE=true:MERGE=true:LATE=true:FORGE=true \
  pipe_base:jsl_pipe:WIN=2:TICKS=false:PROBES=false:ACK_PROBES=false:REFUSALS=false \
  pipe_loss:jsl_pipe:NQP=1:RETIRES=false

# Rules that were replaced, each of which must still fail the invariant
# named by the word given.
# name  model  word  constant=value ...
FAULTS := \
  fault_merge_unreached:jsl_retry:una:MERGE=true:LATE=true:FORGE=true:REACH=false \
  fault_merge_credit_max:jsl_retry:credit:MERGE=true:LATE=true:FORGE=true:CREDIT_MAX=true

name = $(word 1,$(subst :, ,$(1)))

.PHONY: all
all: $(foreach c,$(CONFIGS) $(FAULTS),$(OUT)/$(call name,$(c)).ok)

define copy_rule
$(OUT)/$(1).m: $(2).m Makefile
	mkdir -p $(OUT)
	cp $$< $$@
	$(foreach set,$(3),sed -i 's/^  $(word 1,$(subst =, ,$(set))): [^;]*;/  $(word 1,$(subst =, ,$(set))): $(word 2,$(subst =, ,$(set)));/' $$@ && \
	  grep -q '^  $(word 1,$(subst =, ,$(set))): $(word 2,$(subst =, ,$(set)));' $$@ && ) true
endef

define config_rule
$(call copy_rule,$(1),$(2),$(3))

$(OUT)/$(1).ok: $(OUT)/$(1).m
	rumur --deadlock-detection stuck --pack-state off --threads $(THREADS) --output $(OUT)/$(1).c $$<
	$(CC) $(CFLAGS) -o $(OUT)/$(1) $(OUT)/$(1).c
	timeout 300 $(OUT)/$(1) > $(OUT)/$(1).log 2>&1
	grep -q "No error found" $(OUT)/$(1).log
	grep -E "states, .* rules fired" $(OUT)/$(1).log | tee $$@
endef

define fault_rule
$(call copy_rule,$(1),$(2),$(4))

$(OUT)/$(1).ok: $(OUT)/$(1).m
	rumur --deadlock-detection stuck --pack-state off --threads 1 --output $(OUT)/$(1).c $$<
	$(CC) $(CFLAGS) -o $(OUT)/$(1) $(OUT)/$(1).c
	timeout 300 $(OUT)/$(1) > $(OUT)/$(1).log 2>&1; test $$$$? = 1
	grep -q 'invariant ".*$(3).*" failed' $(OUT)/$(1).log
	grep -c '^Rule' $(OUT)/$(1).log | sed 's/$$$$/ rules to the failure/' | tee $$@
endef

$(foreach c,$(CONFIGS),$(eval $(call config_rule,$(word 1,$(subst :, ,$(c))),$(word 2,$(subst :, ,$(c))),$(wordlist 3,9,$(subst :, ,$(c))))))
$(foreach c,$(FAULTS),$(eval $(call fault_rule,$(word 1,$(subst :, ,$(c))),$(word 2,$(subst :, ,$(c))),$(word 3,$(subst :, ,$(c))),$(wordlist 4,10,$(subst :, ,$(c))))))
