# =============================================================================
# Makefile : trace programs, their Spike logs and memory traces
# =============================================================================

CASES_DIR := $(abspath .)
OUT       ?= $(CASES_DIR)/../../../build/cases
PROGRAMS  := sizes copy_list hash_sort atomics
PYTHON    ?= python3
SPIKE     ?= spike

CC        := riscv64-unknown-elf-gcc
CFLAGS    := -march=rv64ima_zifencei -mabi=lp64 -mcmodel=medany -O2 -ffreestanding \
             -fno-builtin -fno-tree-loop-distribute-patterns -nostdlib -nostartfiles -static \
             -T $(CASES_DIR)/link.ld

.PHONY: all traces check clean
.DELETE_ON_ERROR:

all: traces

traces: $(addprefix traces/,$(addsuffix .trace,$(PROGRAMS)))

$(OUT)/%.elf: %.c crt.S common.h link.ld
	@mkdir -p $(OUT)
	$(CC) $(CFLAGS) -o $@ crt.S $<

# Spike exits non-zero when a program reports a failed self-check
$(OUT)/%.log: $(OUT)/%.elf
	$(SPIKE) --isa=rv64ima_zifencei -m0x80000000:0x100000 --log-commits $< 2> $@

traces/%.trace: $(OUT)/%.log $(OUT)/%.elf make_trace.py
	@mkdir -p traces
	$(PYTHON) make_trace.py --elf $(OUT)/$*.elf --log $(OUT)/$*.log --source $*.c --out $@

# The committed traces must be what their programs make today
check: $(addprefix $(OUT)/,$(addsuffix .log,$(PROGRAMS)))
	@for p in $(PROGRAMS); do \
	  $(PYTHON) make_trace.py --elf $(OUT)/$$p.elf --log $(OUT)/$$p.log --source $$p.c \
	    --out $(OUT)/$$p.trace > /dev/null || exit 1; \
	  cmp -s $(OUT)/$$p.trace traces/$$p.trace || { echo "traces/$$p.trace is stale"; exit 1; }; \
	done
	@echo "traces match their programs"

clean:
	rm -rf $(OUT)
