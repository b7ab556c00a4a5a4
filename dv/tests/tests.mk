# Test programs

TESTS_DIR := dv/tests
TESTS_OUT := build/tests
TESTS_PREFIX ?= riscv64-unknown-elf-
TESTS_CC := $(TESTS_PREFIX)gcc
TESTS_OBJCOPY := $(TESTS_PREFIX)objcopy
TESTS_NM := $(TESTS_PREFIX)nm
TESTS_SPIKE ?= spike
TESTS_PYTHON ?= python3

# Spike stops on the tohost write; the instruction limit only ends a runaway
# program, whose log then lacks the tohost store and fails the parser
TESTS_SPIKE_FLAGS := --isa=rv64gc -l --log-commits --instructions=4000000
TESTS_ARCH := -march=rv64gc -mabi=lp64 -mcmodel=medany
TESTS_CFLAGS := $(TESTS_ARCH) -nostdlib -static -O2 -fno-builtin -Wall -Werror \
  -I$(TESTS_DIR)/env -Wl,--no-warn-rwx-segments -T $(TESTS_DIR)/env/link.ld
TESTS_ENV := $(TESTS_DIR)/env/link.ld $(TESTS_DIR)/env/test.h $(TESTS_DIR)/env/common.S

# Program name and its 1 MB physical region, so any four can share memory
TESTS_PROGRAMS := \
  hot_loop_a:0x80000000 \
  hot_loop_b:0x80100000 \
  hot_loop_1c:0x80200000 \
  hot_loop_c:0x80300000 \
  calls_deep:0x80400000 \
  ijump_table:0x80500000 \
  rvc_mixed:0x80600000 \
  cross_boundaries:0x80700000 \
  max_stream:0x80800000 \
  jumps_unpredicted:0x80900000 \
  trap_ecall:0x80a00000 \
  vm_sv39:0x80b00000 \
  vm_sv48:0x80c00000 \
  vm_straddle:0x80d00000 \
  smc_fencei:0x80e00000 \
  pd_jumps:0x80f00000 \
  fence_fill:0x81000000 \
  short_loops:0x81100000 \
  jump_ring:0x81200000 \
  call_chain:0x81300000 \
  case_switch:0x81400000 \
  restart_early_end:0x81500000 \
  stale_end:0x81600000 \
  pd_jumps_b:0x81700000 \
  pd_jumps_c:0x81800000 \
  pd_jumps_d:0x81900000 \
  cov_vm_faults:0x81a00000 \
  cov_walk_redirects:0x81b00000 \
  pd_jumps_long:0x81c00000 \
  full_queue:0x81d00000 \
  full_queue_b:0x81e00000 \
  full_queue_c:0x81f00000 \
  full_queue_d:0x82000000 \
  parcel_limit:0x82100000 \
  block_ring_a:0x83a00000 \
  block_ring_b:0x83b00000 \
  block_ring_c:0x83c00000 \
  block_ring_d:0x83d00000

# Cases worked by hand in the design reviews
TESTS_PROGRAMS += \
  window_ends:0x84800000 \
  pd_kept_ends:0x84900000 \
  pd_fill_wait:0x84a00000 \
  pd_fault_jump:0x84b00000

# Programs that also hold code 1 TB above their region (section .high), for a 512 GB leaf to map. Spike
# gets memory there, and the testbench loads the section from NAME.high.bin.
TESTS_HIGH_OFFSET := 0x10000000000
TESTS_HIGH_PROGRAMS := \
  sfence_512g:0x85000000

TESTS_PROGRAMS += $(TESTS_HIGH_PROGRAMS)

TESTS_NAMES := $(foreach entry,$(TESTS_PROGRAMS),$(word 1,$(subst :, ,$(entry))))

# Sources of one program: its .S or .c, the C start-up code, generated tables
tests_source = $(firstword $(wildcard $(TESTS_DIR)/cases/$(1).S $(TESTS_DIR)/cases/$(1).c))
tests_extra = $(if $(filter %.c,$(call tests_source,$(1))),$(TESTS_DIR)/env/crt.S) \
  $(if $(wildcard $(TESTS_DIR)/cases/$(1).pt),$(TESTS_OUT)/$(1)/pt.S)

define tests_program_rules
$(TESTS_OUT)/$(1)/pt.S: $(TESTS_DIR)/cases/$(1).pt $(TESTS_DIR)/gen_pagetables.py
	@mkdir -p $(TESTS_OUT)/$(1)
	$(TESTS_PYTHON) $(TESTS_DIR)/gen_pagetables.py $$< --base $(2) \
	  --asm $$@ --header $(TESTS_OUT)/$(1)/vm_layout.h

$(TESTS_OUT)/$(1).elf: $(call tests_source,$(1)) $(call tests_extra,$(1)) $(TESTS_ENV) \
  $(TESTS_DIR)/env/vm_driver.S
	@mkdir -p $(TESTS_OUT)/$(1)
	$(TESTS_CC) $(TESTS_CFLAGS) $$(TESTS_HIGH_LDFLAGS) -I$(TESTS_OUT)/$(1) -Wl,--defsym=PROG_BASE=$(2) \
	  -o $$@ $(call tests_extra,$(1)) $(call tests_source,$(1)) $(TESTS_DIR)/env/common.S
endef

$(foreach entry,$(TESTS_PROGRAMS),$(eval $(call tests_program_rules,$(word 1,$(subst :, ,$(entry))),$(word 2,$(subst :, ,$(entry))))))

# Link .high 1 TB above .vm, and keep it out of the flat image from the region base
tests_high_base = $(shell printf '0x%x' $$(($(1) + $(TESTS_HIGH_OFFSET))))

define tests_high_rules
$(TESTS_OUT)/$(1).elf: TESTS_HIGH_LDFLAGS = -Wl,--section-start=.high=$(call tests_high_base,$(2) + 0x20000)

$(TESTS_OUT)/$(1).bin: $(TESTS_OUT)/$(1).elf
	$(TESTS_OBJCOPY) -O binary -R .high $$< $$@

$(TESTS_OUT)/$(1).high.bin: $(TESTS_OUT)/$(1).elf
	$(TESTS_OBJCOPY) -O binary -j .high $$< $$@

$(TESTS_OUT)/$(1).log: TESTS_SPIKE_FLAGS += -m0x80000000:0x80000000,$(call tests_high_base,$(2)):0x100000
endef

$(foreach entry,$(TESTS_HIGH_PROGRAMS),$(eval $(call tests_high_rules,$(word 1,$(subst :, ,$(entry))),$(word 2,$(subst :, ,$(entry))))))

# Generated programs rand_SEED, one for each such name in the test list, each in
# the region its seed picks. Four programs of a test need seeds that differ
# modulo 1024.
TESTS_RANDOM_LIST ?= $(or $(TB_LIST),dv/tb/tests.list)
TESTS_RANDOM_BUDGET ?= 40000
TESTS_RANDOM_NAMES := $(sort $(filter rand_%,$(shell sed -e 's/\#.*//' $(TESTS_RANDOM_LIST))))
tests_random_base = $(shell printf '0x%x' $$((0x90000000 + ($(1) % 1024) * 0x100000)))

$(TESTS_OUT)/rand_%.S: $(TESTS_DIR)/gen_random.py
	@mkdir -p $(TESTS_OUT)
	$(TESTS_PYTHON) $(TESTS_DIR)/gen_random.py --seed $* --budget $(TESTS_RANDOM_BUDGET) --output $@

# Link, then check that every placed instruction sits at its planned offset
$(TESTS_OUT)/rand_%.elf: $(TESTS_OUT)/rand_%.S $(TESTS_ENV) $(TESTS_DIR)/gen_random.py
	$(TESTS_CC) $(TESTS_CFLAGS) -Wl,--defsym=PROG_BASE=$(call tests_random_base,$*) \
	  -o $@.tmp $< $(TESTS_DIR)/env/common.S
	$(TESTS_NM) -n $@.tmp > $@.nm
	$(TESTS_PYTHON) $(TESTS_DIR)/gen_random.py --seed $* --budget $(TESTS_RANDOM_BUDGET) --check $@.nm
	@mv $@.tmp $@

.PRECIOUS: $(TESTS_OUT)/rand_%.S

# Generated programs under translation, rand_vm_SEED, with their page tables. Seeds 2k and 2k+1
# form a pair that runs one shared code page, held in the region of the even seed, so a test
# must list both. The odd seed's copy of that page serves its own Spike run and is left out of
# its image, because the harness loads the page from the even seed's program.
TESTS_VM_BUDGET ?= 20000
tests_vm_args = --vm --seed $(1) --budget $(TESTS_VM_BUDGET) --base $(call tests_random_base,$(1)) \
  --pair-base $(call tests_random_base,$(shell echo $$(($(1) ^ 1))))
tests_vm_shared = $(shell printf '0x%x' $$(($(call tests_random_base,$(shell echo $$(($(1) & ~1)))) + 0x22000)))

$(TESTS_OUT)/rand_vm_%.S $(TESTS_OUT)/rand_vm_%.pt: $(TESTS_DIR)/gen_random.py $(TESTS_DIR)/gen_pagetables.py
	@mkdir -p $(TESTS_OUT)
	$(TESTS_PYTHON) $(TESTS_DIR)/gen_random.py $(call tests_vm_args,$*) \
	  --output $(TESTS_OUT)/rand_vm_$*.S --pagetables $(TESTS_OUT)/rand_vm_$*.pt

$(TESTS_OUT)/rand_vm_%/pt.S: $(TESTS_OUT)/rand_vm_%.pt
	@mkdir -p $(TESTS_OUT)/rand_vm_$*
	$(TESTS_PYTHON) $(TESTS_DIR)/gen_pagetables.py $< --base $(call tests_random_base,$*) \
	  --asm $@ --header $(TESTS_OUT)/rand_vm_$*/vm_layout.h

$(TESTS_OUT)/rand_vm_%.elf: $(TESTS_OUT)/rand_vm_%.S $(TESTS_OUT)/rand_vm_%/pt.S $(TESTS_ENV)
	$(TESTS_CC) $(TESTS_CFLAGS) -I$(TESTS_OUT)/rand_vm_$* -Wl,--defsym=PROG_BASE=$(call tests_random_base,$*) \
	  -Wl,--section-start=.gen_shared=$(call tests_vm_shared,$*) \
	  -o $@.tmp $(TESTS_OUT)/rand_vm_$*/pt.S $< $(TESTS_DIR)/env/common.S
	$(TESTS_NM) -n $@.tmp > $@.nm
	$(TESTS_PYTHON) $(TESTS_DIR)/gen_random.py $(call tests_vm_args,$*) --check $@.nm
	@mv $@.tmp $@

$(TESTS_OUT)/rand_vm_%.bin: $(TESTS_OUT)/rand_vm_%.elf
	$(TESTS_OBJCOPY) -O binary -R .gen_shared $< $@

.PRECIOUS: $(TESTS_OUT)/rand_vm_%.S $(TESTS_OUT)/rand_vm_%.pt $(TESTS_OUT)/rand_vm_%/pt.S

# Flat image from the region base, and the symbols the testbench reads
$(TESTS_OUT)/%.bin: $(TESTS_OUT)/%.elf
	$(TESTS_OBJCOPY) -O binary $< $@

$(TESTS_OUT)/%.sym: $(TESTS_OUT)/%.elf
	$(TESTS_NM) -n $< > $@

# Commit log; Spike writes it to stderr and exits non-zero on a failed test
$(TESTS_OUT)/%.log: $(TESTS_OUT)/%.elf
	@echo "spike: $*"
	@$(TESTS_SPIKE) $(TESTS_SPIKE_FLAGS) $< 2> $@.tmp || \
	  { echo "spike: $* failed, see $@.tmp"; exit 1; }
	@mv $@.tmp $@

TESTS_OUTPUTS := $(foreach name,$(TESTS_NAMES) $(TESTS_RANDOM_NAMES),$(addprefix $(TESTS_OUT)/$(name),.elf .bin .sym .log))
TESTS_OUTPUTS += $(foreach entry,$(TESTS_HIGH_PROGRAMS),$(TESTS_OUT)/$(word 1,$(subst :, ,$(entry))).high.bin)

.PHONY: tests tests-clean
tests: $(TESTS_OUTPUTS)

tests-clean:
	rm -rf $(TESTS_OUT)
