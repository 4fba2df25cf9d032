# Protocol model checks, run by make model and kept out of CI

BUILD     := ../../build/protocol
RUMUR     ?= rumur
CC        ?= cc
CFLAGS    := -O3 -mcx16
LDLIBS    := -lpthread
TIMEOUT   := 300
MSG_DEPTH := 15

PIPE_RUNS := tn_pipe tn_pipe_drain tn_pipe_clean tn_pipe_susp tn_pipe_token tn_pipe_smt \
             tn_pipe_smt_drain tn_pipe_smt_merge tn_pipe_smt_fill tn_pipe_smt_snoop tn_pipe_repair \
             tn_pipe_abort tn_pipe_fill2
MSG_RUNS  := tn_msg_1line tn_msg_2line tn_msg_smt tn_msg_rsx tn_msg_rsx_store
RUNS := $(MSG_RUNS) $(PIPE_RUNS)
FAIL_RUNS := tn_pipe_repair_nomark tn_pipe_abort_nonotice tn_pipe_abort_nohold tn_pipe_fill2_noowed

.PHONY: all model clean $(addprefix run-,$(RUNS)) $(addprefix fail-,$(FAIL_RUNS))

all model: $(addprefix run-,$(RUNS)) $(addprefix fail-,$(FAIL_RUNS))

$(BUILD):
	mkdir -p $@

# MESSAGE MODEL
# With one thread per L1, one line is checked exhaustively and two lines to a
# bounded depth. Both runs leave out the liveness property, to keep the time of
# the one-thread model, and a bounded search could not decide it. The two-thread
# run has one line, no TSUSPEND, prefetches or L2 evictions, and no transactions
# in the one-thread L1.
ONE_THREAD := -e 's/^  THREADS: 2;/  THREADS: 1;/'
ONE_KEEP    = grep -q '^  THREADS: 1;' $@
NO_LIVE    := -e '/^liveness/,$$d'
NO_LIVE_KEEP = ! grep -q '^liveness' $@

$(BUILD)/tn_msg_1line.m: tn_msg.m | $(BUILD)
	sed $(ONE_THREAD) $(NO_LIVE) -e 's/^  LINES: 2;/  LINES: 1;/' $< > $@
	$(ONE_KEEP) && $(NO_LIVE_KEEP) && grep -q '^  LINES: 1;' $@

$(BUILD)/tn_msg_2line.m: tn_msg.m | $(BUILD)
	sed $(ONE_THREAD) $(NO_LIVE) $< > $@
	$(ONE_KEEP) && $(NO_LIVE_KEEP)

$(BUILD)/tn_msg_smt.m: tn_msg.m | $(BUILD)
	sed -e 's/^  LINES: 2;/  LINES: 1;/' -e 's/^  SUSP: true;/  SUSP: false;/' \
	    -e 's/^  PREFETCH: true;/  PREFETCH: false;/' -e 's/^  L2EVICT: true;/  L2EVICT: false;/' \
	    -e 's/^  SOLOTXN: true;/  SOLOTXN: false;/' $< > $@
	grep -q '^  THREADS: 2;' $@ && grep -q '^  LINES: 1;' $@ && grep -q '^  SUSP: false;' $@ \
	    && grep -q '^  PREFETCH: false;' $@ && grep -q '^  L2EVICT: false;' $@ \
	    && grep -q '^  SOLOTXN: false;' $@

# The read-set extension is checked in two runs on tn_msg_smt's sizes. Neither
# has transactional stores, loads outside a transaction or wrong-path loads in
# the two-thread L1, declined demand fills, or evictions in the one-thread L1,
# which only loads and stores. Lines leave the two-thread L1 only as victims of
# fills outside the model. tn_msg_rsx has transactions of both threads at once
# and no stores in the two-thread L1. tn_msg_rsx_store has stores in it and one
# transaction at a time. Covers in rules that cannot fire in a run are removed:
# a declined fill and a nonspec load on the other thread's W line in both, and
# a dropped WriteBack in tn_msg_rsx, which has no dirty line.
RSX_CUT := -e 's/^  RSEXT: false;/  RSEXT: true;/' -e 's/^  LINES: 2;/  LINES: 1;/' \
           -e 's/^  SUSP: true;/  SUSP: false;/' -e 's/^  PREFETCH: true;/  PREFETCH: false;/' \
           -e 's/^  L2EVICT: true;/  L2EVICT: false;/' -e 's/^  SOLOTXN: true;/  SOLOTXN: false;/' \
           -e 's/^  TXSTORE: true;/  TXSTORE: false;/' -e 's/^  SMTPLAIN: true;/  SMTPLAIN: false;/' \
           -e 's/^  SQUASH: true;/  SQUASH: false;/' -e 's/^  DECLINE: true;/  DECLINE: false;/' \
           -e 's/^  SOLOEVICT: true;/  SOLOEVICT: false;/' -e '/cover "a demand fill is declined"/d' \
           -e '/cover "a nonspec load aborts the other thread"/d'
RSX_KEEP = grep -q '^  RSEXT: true;' $@ && grep -q '^  THREADS: 2;' $@ && grep -q '^  LINES: 1;' $@ \
           && grep -q '^  SUSP: false;' $@ && grep -q '^  PREFETCH: false;' $@ \
           && grep -q '^  L2EVICT: false;' $@ && grep -q '^  SOLOTXN: false;' $@ \
           && grep -q '^  TXSTORE: false;' $@ && grep -q '^  SMTPLAIN: false;' $@ \
           && grep -q '^  SQUASH: false;' $@ && grep -q '^  DECLINE: false;' $@ \
           && grep -q '^  SOLOEVICT: false;' $@ && grep -q '^  EXTFREE: true;' $@ \
           && ! grep -q 'cover "a demand fill is declined"' $@ \
           && ! grep -q 'cover "a nonspec load aborts the other thread"' $@

$(BUILD)/tn_msg_rsx.m: tn_msg.m | $(BUILD)
	sed $(RSX_CUT) -e 's/^  SMTSTORE: true;/  SMTSTORE: false;/' \
	    -e '/cover "a dropped WriteBack sets its marks"/,+1d' $< > $@
	$(RSX_KEEP) && grep -q '^  SMTSTORE: false;' $@ && grep -q '^  TXPAIR: true;' $@ \
	    && ! grep -q 'cover "a dropped WriteBack sets its marks"' $@

$(BUILD)/tn_msg_rsx_store.m: tn_msg.m | $(BUILD)
	sed $(RSX_CUT) -e 's/^  TXPAIR: true;/  TXPAIR: false;/' $< > $@
	$(RSX_KEEP) && grep -q '^  SMTSTORE: true;' $@ && grep -q '^  TXPAIR: false;' $@

$(BUILD)/tn_msg_1line.c $(BUILD)/tn_msg_smt.c $(BUILD)/tn_msg_rsx.c $(BUILD)/tn_msg_rsx_store.c: $(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --quiet --output $@ $<

$(BUILD)/tn_msg_2line.c: $(BUILD)/tn_msg_2line.m
	$(RUMUR) --quiet --bound $(MSG_DEPTH) --output $@ $<

# PIPE MODEL
# The full configuration does not finish in time, so thirteen cuts are checked, each
# with one MSHR and no prefetches. The first eight run one thread:
# - tn_pipe: loads, two lines, one store buffer entry and one writeback entry;
# - tn_pipe_drain: one line and a line of another set taking plain stores, two
#   entries of two stores, no loads;
# - tn_pipe_clean: as tn_pipe_drain with entries of one store, transactional
#   stores to the other line and two writeback entries;
# - tn_pipe_susp: as tn_pipe_clean with one writeback entry, TSUSPEND and TRESUME;
# - tn_pipe_token: two lines and the line of another set, one writeback entry, entries
#   of one store, stores inside a transaction transactional, no loads and no peer;
# - tn_pipe_repair: as tn_pipe with one tag repair of the modelled set at any time, and no
#   transactions;
# - tn_pipe_abort: one line, one buffer entry of one store, one writeback entry, plain loads
#   tracked to their retire, woken replays that C1 sends back;
# - tn_pipe_fill2: as tn_pipe with two fill buffer slots, no peer, woken replays that C1
#   sends back;
# - tn_pipe_smt: two threads, one line, loads of thread 0 and stores of thread 1 only,
#   one buffer entry of one store, one writeback entry, the peer;
# - tn_pipe_smt_drain: two threads storing, one line, two entries of one store, one
#   writeback entry, no loads and no peer;
# - tn_pipe_smt_merge: as tn_pipe_smt_drain with three entries of two stores, plain
#   stores of thread 0 and transactional stores of thread 1;
# - tn_pipe_smt_fill: two lines, plain loads and stores of thread 0, transactional stores
#   of thread 1, one entry of one store, no peer;
# - tn_pipe_smt_snoop: one line, loads of both threads, no stores, the peer, woken replays that
#   C1 sends back.
# No two-thread cut has L2 evictions, TSUSPEND or the line of another set, and only
# tn_pipe_fill2 has a second fill buffer slot.
PIPE_CUT  := -e 's/^  MSHRS: 2;/  MSHRS: 1;/' -e 's/^  PREFETCH: true;/  PREFETCH: false;/'
PIPE_KEEP  = grep -q '^  MSHRS: 1;' $@ && grep -q '^  PREFETCH: false;' $@
DRAIN_CUT := -e 's/^  LINES: 2;/  LINES: 1;/' -e 's/^  LOADS: true;/  LOADS: false;/'
DRAIN_KEEP = grep -q '^  LINES: 1;' $@ && grep -q '^  LOADS: false;' $@

$(BUILD)/tn_pipe.m: tn_pipe.m | $(BUILD)
	sed $(PIPE_CUT) $(ONE_THREAD) -e 's/^  SMBS: 2;/  SMBS: 1;/' -e 's/^  MERGES: 2;/  MERGES: 1;/' \
	    -e 's/^  FAR: true;/  FAR: false;/' -e 's/^  MIXED: true;/  MIXED: false;/' \
	    -e 's/^  L2EVICT: true;/  L2EVICT: false;/' -e 's/^  WBS: 2;/  WBS: 1;/' \
	    -e 's/^  SUSP: true;/  SUSP: false;/' $< > $@
	$(PIPE_KEEP) && $(ONE_KEEP) && grep -q '^  SMBS: 1;' $@ && grep -q '^  MERGES: 1;' $@ \
	    && grep -q '^  FAR: false;' $@ && grep -q '^  MIXED: false;' $@ \
	    && grep -q '^  L2EVICT: false;' $@ && grep -q '^  WBS: 1;' $@ && grep -q '^  SUSP: false;' $@

$(BUILD)/tn_pipe_drain.m: tn_pipe.m | $(BUILD)
	sed $(PIPE_CUT) $(ONE_THREAD) $(DRAIN_CUT) -e 's/^  FARTXN: true;/  FARTXN: false;/' \
	    -e 's/^  SUSP: true;/  SUSP: false;/' -e 's/^  WBS: 2;/  WBS: 1;/' $< > $@
	$(PIPE_KEEP) && $(ONE_KEEP) && $(DRAIN_KEEP) && grep -q '^  FARTXN: false;' $@ \
	    && grep -q '^  SUSP: false;' $@ && grep -q '^  WBS: 1;' $@

$(BUILD)/tn_pipe_clean.m: tn_pipe.m | $(BUILD)
	sed $(PIPE_CUT) $(ONE_THREAD) $(DRAIN_CUT) -e 's/^  MERGES: 2;/  MERGES: 1;/' \
	    -e 's/^  SUSP: true;/  SUSP: false;/' $< > $@
	$(PIPE_KEEP) && $(ONE_KEEP) && $(DRAIN_KEEP) && grep -q '^  MERGES: 1;' $@ && grep -q '^  SUSP: false;' $@

$(BUILD)/tn_pipe_susp.m: tn_pipe.m | $(BUILD)
	sed $(PIPE_CUT) $(ONE_THREAD) $(DRAIN_CUT) -e 's/^  MERGES: 2;/  MERGES: 1;/' \
	    -e 's/^  WBS: 2;/  WBS: 1;/' $< > $@
	$(PIPE_KEEP) && $(ONE_KEEP) && $(DRAIN_KEEP) && grep -q '^  MERGES: 1;' $@ && grep -q '^  WBS: 1;' $@

$(BUILD)/tn_pipe_token.m: tn_pipe.m | $(BUILD)
	sed $(PIPE_CUT) $(ONE_THREAD) -e 's/^  LOADS: true;/  LOADS: false;/' -e 's/^  MERGES: 2;/  MERGES: 1;/' \
	    -e 's/^  L2EVICT: true;/  L2EVICT: false;/' -e 's/^  MIXED: true;/  MIXED: false;/' \
	    -e 's/^  SUSP: true;/  SUSP: false;/' -e 's/^  WBS: 2;/  WBS: 1;/' \
	    -e 's/^  PEER: true;/  PEER: false;/' $< > $@
	$(PIPE_KEEP) && $(ONE_KEEP) && grep -q '^  LOADS: false;' $@ && grep -q '^  MERGES: 1;' $@ \
	    && grep -q '^  L2EVICT: false;' $@ && grep -q '^  MIXED: false;' $@ \
	    && grep -q '^  SUSP: false;' $@ && grep -q '^  WBS: 1;' $@ && grep -q '^  PEER: false;' $@

SMT_CUT := -e 's/^  LINES: 2;/  LINES: 1;/' -e 's/^  FAR: true;/  FAR: false;/' \
           -e 's/^  MIXED: true;/  MIXED: false;/' -e 's/^  L2EVICT: true;/  L2EVICT: false;/' \
           -e 's/^  WBS: 2;/  WBS: 1;/' -e 's/^  SUSP: true;/  SUSP: false;/'
SMT_KEEP = grep -q '^  THREADS: 2;' $@ && grep -q '^  LINES: 1;' $@ && grep -q '^  FAR: false;' $@ \
           && grep -q '^  MIXED: false;' $@ && grep -q '^  L2EVICT: false;' $@ \
           && grep -q '^  WBS: 1;' $@ && grep -q '^  SUSP: false;' $@

$(BUILD)/tn_pipe_smt.m: tn_pipe.m | $(BUILD)
	sed $(PIPE_CUT) $(SMT_CUT) -e 's/^  SMBS: 2;/  SMBS: 1;/' -e 's/^  MERGES: 2;/  MERGES: 1;/' \
	    -e 's/^  LOADERS: 2;/  LOADERS: 1;/' -e 's/^  STORE0: true;/  STORE0: false;/' $< > $@
	$(PIPE_KEEP) && $(SMT_KEEP) && grep -q '^  SMBS: 1;' $@ && grep -q '^  MERGES: 1;' $@ \
	    && grep -q '^  LOADERS: 1;' $@ && grep -q '^  STORE0: false;' $@

$(BUILD)/tn_pipe_smt_drain.m: tn_pipe.m | $(BUILD)
	sed $(PIPE_CUT) $(SMT_CUT) -e 's/^  LOADS: true;/  LOADS: false;/' -e 's/^  MERGES: 2;/  MERGES: 1;/' \
	    -e 's/^  PEER: true;/  PEER: false;/' $< > $@
	$(PIPE_KEEP) && $(SMT_KEEP) && grep -q '^  LOADS: false;' $@ && grep -q '^  MERGES: 1;' $@ \
	    && grep -q '^  PEER: false;' $@

$(BUILD)/tn_pipe_smt_merge.m: tn_pipe.m | $(BUILD)
	sed $(PIPE_CUT) $(SMT_CUT) -e 's/^  LOADS: true;/  LOADS: false;/' -e 's/^  PEER: true;/  PEER: false;/' \
	    -e 's/^  SMBS: 2;/  SMBS: 3;/' -e 's/^  TXN0: true;/  TXN0: false;/' \
	    -e 's/^  PLAIN1: true;/  PLAIN1: false;/' $< > $@
	$(PIPE_KEEP) && $(SMT_KEEP) && grep -q '^  LOADS: false;' $@ && grep -q '^  PEER: false;' $@ \
	    && grep -q '^  SMBS: 3;' $@ && grep -q '^  MERGES: 2;' $@ && grep -q '^  STORE0: true;' $@ \
	    && grep -q '^  TXN0: false;' $@ && grep -q '^  PLAIN1: false;' $@

$(BUILD)/tn_pipe_smt_fill.m: tn_pipe.m | $(BUILD)
	sed $(PIPE_CUT) -e 's/^  FAR: true;/  FAR: false;/' -e 's/^  MIXED: true;/  MIXED: false;/' \
	    -e 's/^  L2EVICT: true;/  L2EVICT: false;/' -e 's/^  WBS: 2;/  WBS: 1;/' -e 's/^  SUSP: true;/  SUSP: false;/' \
	    -e 's/^  SMBS: 2;/  SMBS: 1;/' -e 's/^  MERGES: 2;/  MERGES: 1;/' -e 's/^  LOADERS: 2;/  LOADERS: 1;/' \
	    -e 's/^  PEER: true;/  PEER: false;/' -e 's/^  TXN0: true;/  TXN0: false;/' \
	    -e 's/^  PLAIN1: true;/  PLAIN1: false;/' $< > $@
	$(PIPE_KEEP) && grep -q '^  THREADS: 2;' $@ && grep -q '^  LINES: 2;' $@ && grep -q '^  FAR: false;' $@ \
	    && grep -q '^  MIXED: false;' $@ && grep -q '^  L2EVICT: false;' $@ && grep -q '^  WBS: 1;' $@ \
	    && grep -q '^  SUSP: false;' $@ && grep -q '^  SMBS: 1;' $@ && grep -q '^  MERGES: 1;' $@ \
	    && grep -q '^  LOADERS: 1;' $@ && grep -q '^  PEER: false;' $@ && grep -q '^  TXN0: false;' $@ \
	    && grep -q '^  STORE0: true;' $@ && grep -q '^  PLAIN1: false;' $@

$(BUILD)/tn_pipe_smt_snoop.m: tn_pipe.m | $(BUILD)
	sed $(PIPE_CUT) $(SMT_CUT) -e 's/^  SMBS: 2;/  SMBS: 1;/' -e 's/^  MERGES: 2;/  MERGES: 1;/' \
	    -e 's/^  STORES: true;/  STORES: false;/' -e 's/^  SENDBACK: false;/  SENDBACK: true;/' $< > $@
	$(PIPE_KEEP) && $(SMT_KEEP) && grep -q '^  SMBS: 1;' $@ && grep -q '^  MERGES: 1;' $@ \
	    && grep -q '^  STORES: false;' $@ && grep -q '^  LOADERS: 2;' $@ && grep -q '^  TXN0: true;' $@ \
	    && grep -q '^  PEER: true;' $@ && grep -q '^  SENDBACK: true;' $@

$(BUILD)/tn_pipe_repair.m: tn_pipe.m | $(BUILD)
	sed $(PIPE_CUT) $(ONE_THREAD) -e 's/^  SMBS: 2;/  SMBS: 1;/' -e 's/^  MERGES: 2;/  MERGES: 1;/' \
	    -e 's/^  FAR: true;/  FAR: false;/' -e 's/^  MIXED: true;/  MIXED: false;/' \
	    -e 's/^  L2EVICT: true;/  L2EVICT: false;/' -e 's/^  WBS: 2;/  WBS: 1;/' \
	    -e 's/^  SUSP: true;/  SUSP: false;/' -e 's/^  TXN0: true;/  TXN0: false;/' \
	    -e 's/^  REPAIR: false;/  REPAIR: true;/' $< > $@
	$(PIPE_KEEP) && $(ONE_KEEP) && grep -q '^  SMBS: 1;' $@ && grep -q '^  MERGES: 1;' $@ \
	    && grep -q '^  FAR: false;' $@ && grep -q '^  MIXED: false;' $@ \
	    && grep -q '^  L2EVICT: false;' $@ && grep -q '^  WBS: 1;' $@ && grep -q '^  SUSP: false;' $@ \
	    && grep -q '^  TXN0: false;' $@ && grep -q '^  REPAIR: true;' $@

$(BUILD)/tn_pipe_abort.m: tn_pipe.m | $(BUILD)
	sed $(PIPE_CUT) $(ONE_THREAD) -e 's/^  LINES: 2;/  LINES: 1;/' -e 's/^  SMBS: 2;/  SMBS: 1;/' \
	    -e 's/^  MERGES: 2;/  MERGES: 1;/' -e 's/^  FAR: true;/  FAR: false;/' \
	    -e 's/^  MIXED: true;/  MIXED: false;/' -e 's/^  L2EVICT: true;/  L2EVICT: false;/' \
	    -e 's/^  WBS: 2;/  WBS: 1;/' -e 's/^  SUSP: true;/  SUSP: false;/' \
	    -e 's/^  TRACKPLAIN: false;/  TRACKPLAIN: true;/' -e 's/^  SENDBACK: false;/  SENDBACK: true;/' $< > $@
	$(PIPE_KEEP) && $(ONE_KEEP) && grep -q '^  LINES: 1;' $@ && grep -q '^  SMBS: 1;' $@ \
	    && grep -q '^  MERGES: 1;' $@ && grep -q '^  FAR: false;' $@ && grep -q '^  MIXED: false;' $@ \
	    && grep -q '^  L2EVICT: false;' $@ && grep -q '^  WBS: 1;' $@ && grep -q '^  SUSP: false;' $@ \
	    && grep -q '^  TRACKPLAIN: true;' $@ && grep -q '^  SENDBACK: true;' $@ && grep -q '^  PEER: true;' $@

$(BUILD)/tn_pipe_fill2.m: tn_pipe.m | $(BUILD)
	sed $(PIPE_CUT) $(ONE_THREAD) -e 's/^  SMBS: 2;/  SMBS: 1;/' -e 's/^  MERGES: 2;/  MERGES: 1;/' \
	    -e 's/^  FAR: true;/  FAR: false;/' -e 's/^  MIXED: true;/  MIXED: false;/' \
	    -e 's/^  L2EVICT: true;/  L2EVICT: false;/' -e 's/^  WBS: 2;/  WBS: 1;/' \
	    -e 's/^  SUSP: true;/  SUSP: false;/' -e 's/^  PEER: true;/  PEER: false;/' \
	    -e 's/^  SENDBACK: false;/  SENDBACK: true;/' -e 's/^  FBS: 1;/  FBS: 2;/' $< > $@
	$(PIPE_KEEP) && $(ONE_KEEP) && grep -q '^  SMBS: 1;' $@ && grep -q '^  MERGES: 1;' $@ \
	    && grep -q '^  FAR: false;' $@ && grep -q '^  MIXED: false;' $@ \
	    && grep -q '^  L2EVICT: false;' $@ && grep -q '^  WBS: 1;' $@ && grep -q '^  SUSP: false;' $@ \
	    && grep -q '^  PEER: false;' $@ && grep -q '^  SENDBACK: true;' $@ && grep -q '^  FBS: 2;' $@ \
	    && grep -q '^  LINES: 2;' $@ && grep -q '^  TXN0: true;' $@

# FIX REMOVED
# A copy of a cut with one rule taken out, a deliberate test bug, must fail with the error
# named here, so that the cut is seen to check the rule. tn_pipe_repair_nomark leaves the
# repair without its mark and hold.
NOMARK := -e 's/^        rmarknew := rage >= 1;/        rmarknew := false;/' \
          -e 's/^        rholdnew := rmarknew & rage >= RHOLDAGE;/        rholdnew := false;/'

$(BUILD)/tn_pipe_repair_nomark.m: $(BUILD)/tn_pipe_repair.m
	sed $(NOMARK) $< > $@
	test $$(diff $< $@ | grep -c '^>') -eq 2

fail-tn_pipe_repair_nomark: FAIL_ERROR := a repair waits at the head beyond its bound

# tn_pipe_abort_nonotice: the abort pulse invalidates W lines without notices.
$(BUILD)/tn_pipe_abort_nonotice.m: $(BUILD)/tn_pipe_abort.m
	sed -e '/^          Notice(way\[i\].tag);$$/d' $< > $@
	test $$(diff $< $@ | grep -c '^<') -eq 1 && test $$(diff $< $@ | grep -c '^>') -eq 0

fail-tn_pipe_abort_nonotice: FAIL_ERROR := retire to a lost line without notice

# tn_pipe_abort_nohold: a woken replay that C1 sends back lets the acknowledgement go.
NOHOLD := '/^      seen\[EV_SENT_BACK\] := true;$$/a\      Release(lp[1].line, ld);'

$(BUILD)/tn_pipe_abort_nohold.m: $(BUILD)/tn_pipe_abort.m
	sed -e $(NOHOLD) $< > $@
	test $$(diff $< $@ | grep -c '^>') -eq 1 && test $$(diff $< $@ | grep -c '^<') -eq 0

fail-tn_pipe_abort_nohold: FAIL_ERROR := fill acknowledged while a woken load waits for it

# tn_pipe_fill2_noowed: M2 evicts a line whose fill acknowledgement is owed, and takes the
# token for it.
NOOWED := -e 's/^        elsif Owed(way\[m\].tag) then$$/        elsif false then/' \
          -e 's/^      token := !Owed(way\[mop.vic\].tag);$$/      token := true;/'

$(BUILD)/tn_pipe_fill2_noowed.m: $(BUILD)/tn_pipe_fill2.m
	sed $(NOOWED) $< > $@
	test $$(diff $< $@ | grep -c '^>') -eq 2 && test $$(diff $< $@ | grep -c '^<') -eq 2

fail-tn_pipe_fill2_noowed: FAIL_ERROR := victim notice sent before the fill acknowledgement of its line

$(addprefix $(BUILD)/,$(addsuffix .c,$(PIPE_RUNS) $(FAIL_RUNS))): $(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --quiet --output $@ $<

# -O3 takes about 40 % less CPU time than -O2 on the one-line message run, with the
# same states and rules.
$(BUILD)/%: $(BUILD)/%.c Makefile
	$(CC) $(CFLAGS) -o $@ $< $(LDLIBS)

# A violation, a deadlock, a time-out or a missing summary fails the run.
$(addprefix run-,$(RUNS)): run-%: $(BUILD)/%
	@echo "== $*"
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $< > $(BUILD)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	grep -v 'states explored in' $(BUILD)/$*.log | sed -n '/error trace/,$$p' | tail -n 80; \
	grep -A2 'State Space Explored' $(BUILD)/$*.log | tail -n 1; \
	echo "   exit $$rc, wall time $$((end - start)) s"; \
	test $$rc -eq 0 && grep -q 'No error found' $(BUILD)/$*.log

# A copy with a rule removed passes only when its verifier stops on the error it names. A
# time-out, a crash or any other error fails it.
$(addprefix fail-,$(FAIL_RUNS)): fail-%: $(BUILD)/%
	@echo "== $* (must fail)"
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $< > $(BUILD)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	grep -A2 'State Space Explored' $(BUILD)/$*.log | tail -n 1; \
	echo "   exit $$rc, wall time $$((end - start)) s"; \
	test $$rc -ne 0 && test $$rc -ne 124 && grep -q '1 error(s) found' $(BUILD)/$*.log \
	    && grep -q '$(FAIL_ERROR)' $(BUILD)/$*.log

clean:
	rm -rf $(BUILD)
