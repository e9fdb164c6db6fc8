# dv/sw.mk: test programs and their commit logs (included by the top Makefile; run from the
# repository root). `make cases` builds every program of dv/tests/cases into
# build/cases/<name>.elf, runs it on QEMU's virt machine one instruction per translation block
# with a deterministic instruction-count clock, and converts the exec/interrupt log into the
# normalized commit log build/cases/<name>.commit (doc/stream.rst, "Retirement ingress").
# The converter's summary line checks the number of retired instructions and the trap lines
# of each program (SW_CHECK_<name>). Needs riscv64-unknown-elf-gcc and -objdump
# (gcc-riscv64-unknown-elf), qemu-system-riscv64 (qemu-system-misc) and python3.

SW_SRC_DIR := dv/tests/cases
SW_OUT     := build/cases
SW_CONVERT := dv/scripts/qemu2commit.py

SW_KERNELS := crc32 fir matmul sort fsm memcpy loop20k
SW_TRAPS   := trap_ecall trap_illegal trap_timer trap_priv
SW_PROGS   := $(SW_KERNELS) $(SW_TRAPS)

SW_CC      ?= riscv64-unknown-elf-gcc
SW_OBJDUMP ?= riscv64-unknown-elf-objdump
SW_QEMU    ?= qemu-system-riscv64
SW_PYTHON  ?= python3
SW_TIMEOUT ?= 300

# No compressed instructions: the trace decoder steps 4 bytes.
SW_CFLAGS  := -march=rv64im_zicsr -mabi=lp64 -mcmodel=medany -O2 -ffreestanding -fno-builtin \
              -nostdlib -Wall -Wextra -Werror -I$(SW_SRC_DIR)
SW_LDFLAGS := -T $(SW_SRC_DIR)/link.ld -Wl,--no-warn-rwx-segments -lgcc
SW_COMMON  := $(SW_SRC_DIR)/crt0.S $(SW_SRC_DIR)/link.ld $(SW_SRC_DIR)/case.h

# one-insn-per-tb: every instruction gets its own exec line. nochain: every TB entry is
# logged. icount shift=0 with sleep=off: the timer counts executed instructions, so the
# interrupt points are the same on every run and host.
SW_QEMU_FLAGS := -machine virt -smp 1 -m 128M -bios none -nographic -monitor none \
                 -serial none -accel tcg,one-insn-per-tb=on -icount shift=0,align=off,sleep=off \
                 -d exec,nochain,int

SW_KERNEL_CHECK := --retired 20000:100000 --expect none
SW_CHECK_crc32        := $(SW_KERNEL_CHECK)
SW_CHECK_fir          := $(SW_KERNEL_CHECK)
SW_CHECK_matmul       := $(SW_KERNEL_CHECK)
SW_CHECK_sort         := $(SW_KERNEL_CHECK)
SW_CHECK_fsm          := $(SW_KERNEL_CHECK)
SW_CHECK_memcpy       := $(SW_KERNEL_CHECK)
SW_CHECK_loop20k      := --retired 19500:20500 --expect none
SW_CHECK_trap_ecall   := --retired 500:20000 --expect exc:0b=8
SW_CHECK_trap_illegal := --retired 100:20000 --expect exc:02=4
SW_CHECK_trap_timer   := --retired 5000:40000 --expect int:07=3
SW_CHECK_trap_priv    := --retired 300:20000 --expect exc:08=3

# $(call SW_NEED,tool): fail with a clear message when a tool is not on PATH.
SW_NEED = @command -v $(1) >/dev/null 2>&1 || \
  { echo "sw.mk: error: $(1) not found on PATH (needed by make cases)" >&2; exit 1; }

.PHONY: cases
cases: $(SW_PROGS:%=$(SW_OUT)/%.commit)
.SECONDARY: $(SW_PROGS:%=$(SW_OUT)/%.elf)

$(SW_OUT)/%.elf: $(SW_SRC_DIR)/%.c $(SW_COMMON) dv/sw.mk
	$(call SW_NEED,$(SW_CC))
	@mkdir -p $(SW_OUT)
	$(SW_CC) $(SW_CFLAGS) $(SW_SRC_DIR)/crt0.S $< $(SW_LDFLAGS) -o $@

$(SW_OUT)/%.commit: $(SW_OUT)/%.elf $(SW_CONVERT) dv/sw.mk
	$(call SW_NEED,$(SW_QEMU))
	$(call SW_NEED,$(SW_OBJDUMP))
	$(call SW_NEED,$(SW_PYTHON))
	@rm -f $@ $(SW_OUT)/$*.qemu.log
	@echo "QEMU $* -> $(SW_OUT)/$*.qemu.log"
	@timeout $(SW_TIMEOUT) $(SW_QEMU) $(SW_QEMU_FLAGS) -kernel $< -D $(SW_OUT)/$*.qemu.log || \
	  { echo "sw.mk: error: $* failed on QEMU (exit status $$?)" >&2; exit 1; }
	$(SW_OBJDUMP) -d $< > $(SW_OUT)/$*.dis
	@$(SW_PYTHON) $(SW_CONVERT) $(SW_OUT)/$*.qemu.log $(SW_OUT)/$*.dis -o $@ $(SW_CHECK_$*) \
	  || { rm -f $@; exit 1; }

# `make sw-check` compiles the software driver (sw/idl_dts.c with its headers) for RISC-V
# (RV64, and RV32 for 32-bit pointers) and with the host compiler, freestanding C99, and fails
# on any warning or on any undefined symbol in an object (the driver calls no library, not
# even a memcpy emitted by the compiler). Objects go to build/swdrv/; nothing is linked or run.
SWDRV_OUT    := build/swdrv
SWDRV_DEPS   := sw/idl_dts.c sw/idl_dts.h sw/include/idl_dts_regs.h dv/sw.mk
SWDRV_CFLAGS := -std=c99 -Wall -Wextra -Werror -pedantic -Wconversion -Wsign-conversion \
                -ffreestanding -O2
SWDRV_RV64   := -march=rv64im_zicsr -mabi=lp64 -mcmodel=medany
SWDRV_RV32   := -march=rv32im_zicsr -mabi=ilp32
SW_HOST_CC   ?= gcc
SW_NM        ?= riscv64-unknown-elf-nm
SW_HOST_NM   ?= nm
SWDRV_OBJS   := $(SWDRV_OUT)/idl_dts.rv64.o $(SWDRV_OUT)/idl_dts.rv32.o \
                $(SWDRV_OUT)/idl_dts.host.o

SWDRV_NEED = @command -v $(1) >/dev/null 2>&1 || \
  { echo "sw.mk: error: $(1) not found on PATH (needed by make sw-check)" >&2; exit 1; }
# $(call SWDRV_NOUNDEF,nm,object): fail, and remove the object, when it has undefined symbols.
SWDRV_NOUNDEF = @u="$$($(1) -u $(2))" || { rm -f $(2); exit 1; }; [ -z "$$u" ] || \
  { echo "sw.mk: error: $(2) needs undefined symbols: $$u" >&2; rm -f $(2); exit 1; }

.PHONY: sw-check
sw-check: $(SWDRV_OBJS)
	@echo "sw-check: sw/idl_dts.c compiled without warnings: $(SWDRV_OBJS)"

$(SWDRV_OUT)/idl_dts.rv64.o: $(SWDRV_DEPS)
	$(call SWDRV_NEED,$(SW_CC))
	$(call SWDRV_NEED,$(SW_NM))
	@mkdir -p $(SWDRV_OUT)
	$(SW_CC) $(SWDRV_CFLAGS) $(SWDRV_RV64) -c sw/idl_dts.c -o $@
	$(call SWDRV_NOUNDEF,$(SW_NM),$@)

$(SWDRV_OUT)/idl_dts.rv32.o: $(SWDRV_DEPS)
	$(call SWDRV_NEED,$(SW_CC))
	$(call SWDRV_NEED,$(SW_NM))
	@mkdir -p $(SWDRV_OUT)
	$(SW_CC) $(SWDRV_CFLAGS) $(SWDRV_RV32) -c sw/idl_dts.c -o $@
	$(call SWDRV_NOUNDEF,$(SW_NM),$@)

$(SWDRV_OUT)/idl_dts.host.o: $(SWDRV_DEPS)
	$(call SWDRV_NEED,$(SW_HOST_CC))
	$(call SWDRV_NEED,$(SW_HOST_NM))
	@mkdir -p $(SWDRV_OUT)
	$(SW_HOST_CC) $(SWDRV_CFLAGS) -c sw/idl_dts.c -o $@
	$(call SWDRV_NOUNDEF,$(SW_HOST_NM),$@)
