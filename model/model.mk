# Protocol models

MODEL_DIR   ?= model
MODEL_BUILD ?= build/model
RUMUR       ?= rumur
MODEL_CC    ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
# verifier threads of a passing run, empty for all hardware threads
MODEL_THREADS ?=

# release 1.1 sizes: one GET, one engine writer, one host operation of each kind
R11_SIZES := NGET=1,RETRY_BUDGET=2,HOST_WRITES=1,HOST_DELETES=1,HOST_MOVES=1,HOST_INSERTS=1,SPARE=1
R11_DELETE := $(R11_SIZES),NPUT=0,NDEL=1,COND=2
R11_COND_PUT := $(R11_SIZES),COND=1
R11_PUT_DELETE := NGET=1,NDEL=1,HOST_WRITES=1,HOST_MOVES=1,HOST_INSERTS=1,SPARE=1

# GET version report, and release 1.1 runs whose move renumbers the key
GET_VERSION_SIZES := GET_VERSION=1,HOST_WRITES=3,RETRY_BUDGET=2
R11_MOVE_DELETE := $(R11_DELETE),MOVE_NEW_VERSION=1,GET_VERSION=1
R11_MOVE_COND_PUT := $(R11_COND_PUT),MOVE_NEW_VERSION=1,GET_VERSION=1
GET_VERSION_COND := NGET=2,COND=1,HOST_WRITES=1,HOST_MOVES=1,SPARE=1,MOVE_NEW_VERSION=1,GET_VERSION=1
R11_MOVE_ONLY := NGET=1,RETRY_BUDGET=2,HOST_WRITES=0,HOST_MOVES=1,SPARE=1,NPUT=0,NDEL=1,COND=2,MOVE_NEW_VERSION=1,GET_VERSION=1

# multi-GET sharing: batches of two keys on two entries, and one batch beside
# single PUTs in a third context
SHARE_SIZES := NCTX=2,NENT=2,BATCH=1
SHARE_SINGLE_SIZES := NENT=2,BATCH=1,SINGLE_GETS=0,BATCH_LIMIT=1

# release 1.3 cache: two GETs beside an engine PUT, a host writer and flushes;
# three GETs so that a locked GET meets a hit on a later fill; and a delete
# whose memory is reused for another key, with LIFETIME writes. Every run keeps
# the engine's rule that a hit after a flush of its table is stale, except the
# run that shows why the rule is needed.
CACHE_SIZES := CACHE=1,GET_VERSION=1,NGET=2,NPUT=1,RETRY_BUDGET=1,CACHE_FLUSHES=1,STALE_AFTER_FLUSH=1
CACHE_THREE_GETS := CACHE=1,GET_VERSION=1,NGET=3,NPUT=0,HOST_WRITES=1,RETRY_BUDGET=1,CACHE_FLUSHES=1,STALE_AFTER_FLUSH=1
CACHE_REUSE := $(CACHE_SIZES),HOST_WRITES=1,HOST_REUSE=1,REUSE_OTHER_KEY=1
CACHE_LIFETIME := $(CACHE_REUSE),LIFETIME_WRITES=1

# run name, source, expected result (pass, or the failure text with dots for
# spaces), constants. A source written as model+name is the model with the
# test fault in model/planted/name.patch applied to its copy. A planted run
# uses one thread so that it reports the shortest counterexample.
MODEL_RUNS := \
  protocol:ukv_protocol:pass:HOST_WRITES=3,RETRY_BUDGET=2 \
  protocol_two_puts:ukv_protocol:pass:NPUT=2 \
  protocol_move:ukv_protocol:pass:HOST_MOVE=1 \
  protocol_reuse:ukv_protocol:pass:HOST_REUSE=1 \
  protocol_delete:ukv_protocol:pass:$(R11_DELETE) \
  protocol_cond_put:ukv_protocol:pass:$(R11_COND_PUT) \
  protocol_put_delete:ukv_protocol:pass:$(R11_PUT_DELETE) \
  protocol_get_version:ukv_protocol:pass:$(GET_VERSION_SIZES) \
  protocol_get_version_reuse:ukv_protocol:pass:GET_VERSION=1,HOST_REUSE=1 \
  protocol_move_version_delete:ukv_protocol:pass:$(R11_MOVE_DELETE) \
  protocol_move_version_put:ukv_protocol:pass:$(R11_MOVE_COND_PUT) \
  protocol_get_version_cond:ukv_protocol:pass:$(GET_VERSION_COND) \
  pipe:ukv_ctx_pipe:pass: \
  pipe_two_entries:ukv_ctx_pipe:pass:NENT=2,NHASH=3 \
  pipe_share:ukv_ctx_pipe:pass:$(SHARE_SIZES) \
  pipe_share_single:ukv_ctx_pipe:pass:$(SHARE_SINGLE_SIZES) \
  pipe_share_forward:ukv_ctx_pipe:pass:$(SHARE_SIZES),SHARE_FORWARD=1 \
  planted_move_unlocked:ukv_protocol:did.not.hold.in.its.lifetime:HOST_MOVE=1,MOVE_LOCK_RULE=0 \
  planted_record_wrap:ukv_protocol:mix.of.two.values:HOST_WRITES=4,RECORD_SAMPLED_BEFORE_RELEASE=0 \
  planted_record_reuse:ukv_protocol:mix.of.two.values:HOST_REUSE=1,RECORD_SAMPLED_BEFORE_RELEASE=0 \
  planted_release_ro:ukv_protocol:release.visible.before.its.data:RELEASE_RO_CLEAR=0 \
  planted_lease_release:ukv_protocol:mix.of.two.values:LEASE_KEEPS_CONFIRMED_LOCK=0 \
  planted_reuse_early:ukv_protocol:odd.version.exactly.while.a.lock.is.held:HOST_REUSE=1,REUSE_WAITS_FOR_WRITES=0 \
  planted_no_interlock:ukv_ctx_pipe:at.most.one.owner:ENTRY_INTERLOCK=0 \
  planted_wake_race:ukv_ctx_pipe:chain.holds.exactly.the.waiters:ENTRY_INTERLOCK=2 \
  planted_wake_race_owner:ukv_ctx_pipe:lock.event.from.a.non-owner:ENTRY_INTERLOCK=2,CHECK_CHAIN=0,CHECK_OWNERS=0,CHECK_IDLE=0,CHECK_SHARE=0 \
  planted_share_no_interlock:ukv_ctx_pipe+share_no_interlock:no.context.is.leaked:$(SHARE_SIZES) \
  planted_share_replay_race:ukv_ctx_pipe+share_replay_race:no.context.is.leaked:$(SHARE_SIZES) \
  planted_share_no_hold:ukv_ctx_pipe+share_no_hold:a.leader.is.never.freed:$(SHARE_SIZES) \
  planted_cas_even_mismatch:ukv_protocol+cas_even_mismatch:VERSION_MISMATCH.on.a.version.the.live.key.never.held:$(R11_DELETE) \
  planted_search_stored_line:ukv_protocol+search_stored_line:engine.cleared.a.slot.that.links.another.object:$(R11_DELETE) \
  planted_get_report_locked_v:ukv_protocol+get_report_locked_v:GET.reported.a.version.that.does.not.go.with.its.value:$(GET_VERSION_SIZES) \
  planted_get_report_first_version:ukv_protocol+get_report_first_version:GET.reported.a.version.that.does.not.go.with.its.value:$(GET_VERSION_SIZES) \
  planted_mismatch_compare_value:ukv_protocol+mismatch_compare_value:VERSION_MISMATCH.other.than.the.version.of.the.linked.object:$(R11_MOVE_ONLY) \
  cache:ukv_protocol:pass:$(CACHE_SIZES),HOST_WRITES=2 \
  cache_three_gets:ukv_protocol:pass:$(CACHE_THREE_GETS) \
  cache_reuse:ukv_protocol:pass:$(CACHE_REUSE) \
  cache_lifetime_write:ukv_protocol:pass:$(CACHE_LIFETIME) \
  cache_lifetime_write_no_rule:ukv_protocol:GET.reported.a.version.that.does.not.go.with.its.value:$(CACHE_LIFETIME),STALE_AFTER_FLUSH=0 \
  planted_cache_hit_no_compare:ukv_protocol+cache_hit_no_compare:GET.reported.a.version.that.does.not.go.with.its.value:$(CACHE_SIZES),HOST_WRITES=1 \
  planted_cache_hit_no_lifetime:ukv_protocol+cache_hit_no_lifetime:GET.reported.a.version.that.does.not.go.with.its.value:$(CACHE_REUSE) \
  planted_cache_hit_cached_version:ukv_protocol+cache_hit_cached_version:GET.reported.a.version.that.does.not.go.with.its.value:$(CACHE_THREE_GETS) \
  planted_cache_stale_object_read:ukv_protocol+cache_stale_object_read:GET.reported.a.version.that.does.not.go.with.its.value:$(CACHE_REUSE) \
  planted_cache_fill_across_flush:ukv_protocol+cache_fill_across_flush:GET.reported.a.version.that.does.not.go.with.its.value:$(CACHE_LIFETIME)

# run names to keep, empty for every run
MODEL_ONLY ?=
MODEL_SELECTED := $(if $(MODEL_ONLY),$(filter $(addsuffix :%,$(MODEL_ONLY)),$(MODEL_RUNS)),$(MODEL_RUNS))

.PHONY: model
model:
	@command -v $(RUMUR) >/dev/null 2>&1 || apt-get install -y rumur
	@mkdir -p $(MODEL_BUILD)
	@fail=0; \
	for run in $(MODEL_SELECTED); do \
	  name=$$(echo "$$run" | cut -d: -f1); \
	  src=$$(echo "$$run" | cut -d: -f2); \
	  fault=; case $$src in *+*) fault=$${src#*+}; src=$${src%%+*};; esac; \
	  want=$$(echo "$$run" | cut -d: -f3); \
	  sets=$$(echo "$$run" | cut -d: -f4 | tr ',' ' '); \
	  echo "model: $$name ($$src $$fault $$sets)"; \
	  cp $(MODEL_DIR)/$$src.m $(MODEL_BUILD)/$$name.m; \
	  if [ -n "$$fault" ]; then \
	    patch -s $(MODEL_BUILD)/$$name.m < $(MODEL_DIR)/planted/$$fault.patch || exit 1; \
	  fi; \
	  for kv in $$sets; do \
	    sed -i "s/^  $${kv%%=*}: [0-9]*;/  $${kv%%=*}: $${kv#*=};/" $(MODEL_BUILD)/$$name.m; \
	  done; \
	  threads="$(if $(MODEL_THREADS),--threads $(MODEL_THREADS))"; \
	  [ "$$want" = pass ] || threads="--threads 1"; \
	  $(RUMUR) $$threads --deadlock-detection stuck $(MODEL_BUILD)/$$name.m -o $(MODEL_BUILD)/$$name.c || exit 1; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$$name $(MODEL_BUILD)/$$name.c -lpthread || exit 1; \
	  start=$$(date +%s.%N); \
	  $(MODEL_BUILD)/$$name > $(MODEL_BUILD)/$$name.log 2>&1; \
	  end=$$(date +%s.%N); \
	  states=$$(grep -o '[0-9]* states' $(MODEL_BUILD)/$$name.log | tail -1); \
	  secs=$$(awk "BEGIN { printf \"%.1f\", $$end - $$start }"); \
	  if [ "$$want" = pass ]; then \
	    if grep -q 'No error found' $(MODEL_BUILD)/$$name.log; then \
	      echo "  PASS  $$states, $$secs s"; \
	    else \
	      echo "  FAIL  $$(grep -m1 -E 'failed|deadlock' $(MODEL_BUILD)/$$name.log)"; fail=1; \
	    fi; \
	  else \
	    if grep -q "$$want" $(MODEL_BUILD)/$$name.log; then \
	      echo "  PASS  planted fault found: $$want ($$states, $$secs s)"; \
	    else \
	      echo "  FAIL  planted fault not found: $$want"; fail=1; \
	    fi; \
	  fi; \
	done; \
	exit $$fail
