# Descriptor ring and register model

from . import ty_model as tm


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


class Execution:
    """One descriptor taken from the ring, with its outcome."""

    def __init__(self, count, index, job):
        self.count = count
        self.index = index
        self.job = job
        self.code = tm.OK
        self.status_failed = False
        self.result = None
        # Which check gave DESC_ERROR: validation or bias
        self.cause = None
        # Whether the job left its fetch, validation and hold, or None after an abort
        self.started = False
        # Pass of a build that a bus error ended, count or place
        self.failed_pass = None


class Engine:
    def __init__(self, runner, bias_en=1, radius_en=1):
        self.runner = runner
        self.bias_en = bias_en
        self.radius_en = radius_en
        self.ring_slots = {}
        self.error_ranges = []
        self.history = []
        self.reset()

    def reset(self):
        self.enable = 0
        self.halted = 0
        self.head = 0
        self.tail = 0
        self.release = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.err_info = 0
        self.err_head = 0
        self.last_error = 0
        self.table = None
        self.table_known = True
        self.occupancy = 0
        self.stash_high = 0
        self.ring_base = 0
        self.ring_log2 = 0
        self.fetched = False
        self.held = False
        self.pending_abort = False

    # Register writes

    def write(self, name, value):
        value &= 0xFFFFFFFF
        busy = self.fetched
        if name == "CTRL":
            if value & tm.CTRL_ABORT and self._in_progress():
                self.fetched = True
                self.pending_abort = True
            if value & tm.CTRL_RESUME and self.halted:
                self.halted = 0
            new_enable = value & 1
            if self.enable and not new_enable and self._in_progress():
                self.fetched = True
            self.enable = new_enable
        elif name == "IRQ_STATUS":
            self.irq_status &= ~value & 3
        elif name == "IRQ_ENABLE":
            self.irq_enable = value & 3
        elif name == "RING_BASE_LO" and not (self.enable or busy):
            self.ring_base = (self.ring_base & ~0xFFFFFFFF) | (value & 0xFFFFFF80)
        elif name == "RING_BASE_HI" and not (self.enable or busy):
            self.ring_base = (self.ring_base & 0xFFFFFFFF) | ((value & 0xFF) << 32)
        elif name == "RING_SIZE" and not (self.enable or busy):
            self.ring_log2 = value & 0xF
        elif name == "RING_TAIL":
            self.tail = value
        elif name == "RING_RELEASE":
            self.release = value

    def _in_progress(self):
        if self.fetched:
            return True
        return bool(self.enable and not self.halted and self.head != self.tail)

    # Register reads

    def read(self, name):
        if name == "ID":
            return tm.ID_VALUE
        if name == "CONFIG":
            return self.bias_en | (self.radius_en << 1)
        if name == "CTRL":
            return self.enable
        if name == "STATUS":
            return (int(self.fetched) | (self.halted << 1)
                    | (int(self.table is not None) << 2) | (self.last_error << 8))
        if name == "IRQ_STATUS":
            return self.irq_status
        if name == "IRQ_ENABLE":
            return self.irq_enable
        if name == "RING_BASE_LO":
            return self.ring_base & 0xFFFFFF80
        if name == "RING_BASE_HI":
            return (self.ring_base >> 32) & 0xFF
        if name == "RING_SIZE":
            return self.ring_log2
        if name == "RING_TAIL":
            return self.tail
        if name == "RING_RELEASE":
            return self.release
        if name == "RING_HEAD":
            return self.head
        if name == "ERR_INFO":
            return self.err_info
        if name == "ERR_HEAD":
            return self.err_head
        if name == "TABLE_OCCUPANCY":
            return self.occupancy
        if name == "STASH_HIGH":
            return self.stash_high
        raise KeyError(name)

    def status_mask(self):
        return 0xFF07 if self.table_known else 0xFF03

    def irq_level(self):
        return int(bool(self.irq_status & self.irq_enable))

    # Error ranges of the memory model

    def mem_error(self, low, high, kind):
        self.error_ranges = [r for r in self.error_ranges if r[1] <= low or r[0] >= high]
        if kind != "none":
            self.error_ranges.append((low, high, kind))

    def hits_error(self, ranges, direction):
        for low, high in ranges:
            for err_low, err_high, kind in self.error_ranges:
                if direction in kind and low < err_high and err_low < high:
                    return True
        return False

    # Engine progress

    def settle(self):
        """Run descriptors until the engine can go no further."""
        while True:
            if self.halted:
                return
            if not self.fetched:
                if not self.enable or self.head == self.tail:
                    return
                self.fetched = True
            size = 1 << self.ring_log2
            index = self.head % size
            job = self.ring_slots.get(index)
            execution = Execution(self.head, index, job)
            desc_addr = self.ring_base + 128 * index
            words = self.runner.words(job)

            # Fetch, hold and validate
            if self.hits_error([(desc_addr, desc_addr + 96)], "r"):
                execution.code = tm.BUS_ERROR
            elif self.pending_abort:
                execution.code = tm.ABORTED
                execution.started = None
                self._abandon(words)
            else:
                # Validation and the table check come before a WAIT hold
                wait = (words[0] >> 9) & 1
                code = tm.validate(words, self.bias_en, self.radius_en)
                if not code and (words[0] & 0xF) == tm.OP_ATTN and self.table is None:
                    code = tm.NO_TABLE
                if not code and wait and signed32(self.release - self.head) <= 0:
                    self.held = True
                    return
                self.held = False
                if code:
                    execution.code = code
                    execution.cause = "validation"
                else:
                    execution.started = True
                    self.runner.run(self, execution, words)

            # Write the status and retire
            self.pending_abort = False
            self.held = False
            if self.hits_error([(desc_addr + 96, desc_addr + 128)], "w"):
                execution.status_failed = True
            self._retire(execution, words)

    def _abandon(self, words):
        # An aborted build may or may not have started, so its table state is unknown
        if (words[0] & 0xF) == tm.OP_BUILD:
            if self.table is not None:
                self.table = None
                self.table_known = False
            self.occupancy = None
            self.stash_high = None

    def _retire(self, execution, words):
        self.history.append(execution)
        self.fetched = False
        self.head = (self.head + 1) & 0xFFFFFFFF
        code = execution.code
        if execution.status_failed:
            code = tm.BUS_ERROR
            # A build whose status write fails leaves no valid table
            if (words[0] & 0xF) == tm.OP_BUILD:
                self.table = None
        if code:
            self.last_error = code
            self.err_info = code | (int(execution.status_failed) << 8)
            self.err_head = execution.count
            self.irq_status |= 2
            self.halted = 1
        elif (words[0] >> 8) & 1:
            self.irq_status |= 1
