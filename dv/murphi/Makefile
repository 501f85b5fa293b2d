OUT     ?= ../../build/murphi
RUMUR   ?= rumur
CC      ?= cc
CFLAGS  ?= -O2 -mcx16
TIMEOUT ?= 300

# Fix-off variants and the error each one must report
BUGS := pipe_dr1 pipe_dr2 pipe_starve msg_dr1 msg_dr2
pipe_dr1.fix    := FIX_DR1
pipe_dr2.fix    := FIX_DR2
pipe_starve.fix := FIX_STARVE
msg_dr1.fix     := FIX_DR1
msg_dr2.fix     := FIX_DR2
pipe_dr1.expect    := dirty data resident or written back\|returns stale data
pipe_dr2.expect    := MSHR freed with a target not answered
pipe_starve.expect := oldest entry starves
msg_dr1.expect     := dirty data resident or written back\|returns stale data
msg_dr2.expect     := MSHR freed with a target not answered

# Short searches run on one thread, so their traces are the same every time.
THREADS = $(if $(filter pipe_starve pipe msg,$*),0,1)

# The cycle model stutters in idle cycles, so it checks deadlock by invariant.
pipe.deadlock := off
msg.deadlock  := stuck

.PHONY: all bugs clean
.DELETE_ON_ERROR:

all: $(OUT)/pipe.log $(OUT)/msg.log

bugs: $(addprefix $(OUT)/,$(addsuffix .log,$(BUGS)))

$(OUT):
	mkdir -p $@

$(OUT)/%.m: %.m | $(OUT)
	cp $< $@

$(foreach b,$(BUGS),$(eval $(OUT)/$(b).m: $(firstword $(subst _, ,$(b))).m | $(OUT) ; \
	sed 's/^\(  $($(b).fix):\) true;/\1 false;/' $$< > $$@ && grep -q '^  $($(b).fix): false;' $$@))

$(OUT)/%.c: $(OUT)/%.m
	$(RUMUR) --threads $(THREADS) --deadlock-detection $($(firstword $(subst _, ,$*)).deadlock) --output $@ $<

$(OUT)/%.bin: $(OUT)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(OUT)/pipe.log $(OUT)/msg.log: $(OUT)/%.log: $(OUT)/%.bin
	timeout $(TIMEOUT) $< --colour off > $@ 2>&1; echo "exit $$?" >> $@
	@grep -v 'thread [0-9]*:\|further liveness' $@ | grep -A3 '^Status'
	@grep -q 'No error found' $@ && grep -q '^exit 0$$' $@

$(addprefix $(OUT)/,$(addsuffix .log,$(BUGS))): $(OUT)/%.log: $(OUT)/%.bin
	timeout $(TIMEOUT) $< --colour off > $@ 2>&1; echo "exit $$?" >> $@
	@grep -m1 -E 'failed' $@
	@grep -E -m1 'states, .* rules fired' $@
	@grep -q '$($*.expect)' $@ && ! grep -q '^exit 124$$' $@

clean:
	rm -rf $(OUT)
