BUILD ?= build
TRACE_DIR := $(BUILD)/traces
TRACE_CHECK_DIR := dv/tests/cases/trace_check

TRACE_KERNELS := spmv list tree hash isort stride spmv8 spmv8_rows colscan
TRACE_SYNTHETIC := rand_values null_lists cyclic_lists noncanonical index_wrap supervisor
TRACE_NAMES := $(TRACE_KERNELS) $(TRACE_SYNTHETIC)
TRACE_FILES := $(TRACE_NAMES:%=$(TRACE_DIR)/%.trace)

RISCV_CC ?= riscv64-unknown-elf-gcc
QEMU_RISCV ?= qemu-riscv64
KERNEL_CFLAGS := -O2 -march=rv64imafd -mabi=lp64d -ffreestanding -fno-builtin \
	-fno-tree-loop-distribute-patterns -Wall -Wextra -Werror
KERNEL_LDFLAGS := -nostdlib -static -Wl,--build-id=none -Wl,--no-warn-rwx-segments

.PHONY: traces traces-check traces-tools
.SECONDARY: $(TRACE_KERNELS:%=$(TRACE_DIR)/%.elf)

traces: $(TRACE_FILES)
	@python3 dv/scripts/qemu_trace.py --summary $(TRACE_FILES)

traces-tools:
	@command -v $(RISCV_CC) >/dev/null || { echo "traces: $(RISCV_CC) not found, install the Debian package gcc-riscv64-unknown-elf"; exit 1; }
	@command -v $(QEMU_RISCV) >/dev/null || { echo "traces: $(QEMU_RISCV) not found, install the Debian package qemu-user"; exit 1; }

# kernels
$(TRACE_DIR)/%.elf: dv/kernels/%.c dv/kernels/crt0.S dv/kernels/kernel.h | traces-tools
	@mkdir -p $(@D)
	$(RISCV_CC) $(KERNEL_CFLAGS) $(KERNEL_LDFLAGS) -o $@ dv/kernels/crt0.S $< -lgcc

$(TRACE_KERNELS:%=$(TRACE_DIR)/%.trace): $(TRACE_DIR)/%.trace: $(TRACE_DIR)/%.elf dv/scripts/qemu_trace.py | traces-tools
	python3 dv/scripts/qemu_trace.py --qemu $(QEMU_RISCV) -o $@ $<

# synthetic
$(TRACE_SYNTHETIC:%=$(TRACE_DIR)/%.trace): $(TRACE_DIR)/%.trace: dv/scripts/synth_trace.py dv/scripts/qemu_trace.py
	@mkdir -p $(@D)
	python3 dv/scripts/synth_trace.py $* -o $@

# converter check against a hand-written trace
$(TRACE_DIR)/check/loads.elf: $(TRACE_CHECK_DIR)/loads.S $(TRACE_CHECK_DIR)/loads.ld | traces-tools
	@mkdir -p $(@D)
	$(RISCV_CC) -march=rv64imafd -mabi=lp64d $(KERNEL_LDFLAGS) -T $(TRACE_CHECK_DIR)/loads.ld -o $@ $<

traces-check: $(TRACE_DIR)/check/loads.elf dv/scripts/qemu_trace.py | traces-tools
	python3 dv/scripts/qemu_trace.py --qemu $(QEMU_RISCV) -o $(TRACE_DIR)/check/loads.trace $<
	grep -v '^#' $(TRACE_CHECK_DIR)/loads.trace >$(TRACE_DIR)/check/expected.txt
	grep -v '^#' $(TRACE_DIR)/check/loads.trace >$(TRACE_DIR)/check/actual.txt
	diff -u $(TRACE_DIR)/check/expected.txt $(TRACE_DIR)/check/actual.txt
	@echo "traces-check: converter output matches $(TRACE_CHECK_DIR)/loads.trace"
