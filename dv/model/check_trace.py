#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import numpy as np  # noqa: E402

import check_galois  # noqa: E402
import pfc_model as pm  # noqa: E402

# A read sorts ahead of a write in the same cycle, because it returns the value from before the write
ORDER = {"RST": 0, "AXR": 1, "AXW": 2, "INFO": 3, "CSTEP": 4, "CSTALL": 5, "CLOW": 6, "CODED": 7, "LLR": 8,
         "DEC": 9, "DSTALL": 10, "AXWC": 11, "IRQ": 12, "EV": 13}
PROBE_SLACK = 4  # cycles after a reset in which a flushed step may still pass the probe
IRQ_LAG = 1  # the irq pin is registered, so it follows IRQ_STATUS AND IRQ_ENABLE this many cycles late
PUSH_MARGIN = 9  # an information beat this close to the edge of its encoder push may wait for the push


class Mismatch(Exception):
    pass


def read_args(folder):
    path = os.path.join(folder, "args")
    plus = {}
    if os.path.exists(path):
        for word in open(path).read().split():
            if word.startswith("+"):
                key, _, value = word[1:].partition("=")
                plus[key] = value
    return plus


def read_stream(path):
    beats = []
    if os.path.exists(path):
        for line in open(path):
            line = line.split("#")[0].split()
            if len(line) >= 4:
                beats.append((int(line[0]), int(line[1], 16), int(line[2], 16), int(line[3], 16)))
    return beats


class ChannelOrder:
    """Execution edges of one AXI4-Lite channel, from its handshakes in trace order.

    An access executes at the first edge after its request has been taken at which fewer than two earlier
    responses wait, a response taken at that edge still counting, and at most one access executes at an edge.
    Its response is first asserted at that edge, or at the edge at which the waiting response before it is
    taken.
    """

    def __init__(self, name):
        self.name = name
        self.executed = []  # execution edge of every access so far
        self.taken = []     # handshake edge of its response

    def execute(self, taken_at, request, first_asserted):
        edge = max(request + 1, self.executed[-1] + 1 if self.executed else 0)
        while sum(1 for executed, taken in zip(self.executed[-2:], self.taken[-2:])
                  if executed < edge <= taken) >= 2:
            edge += 1
        expected = max(edge, self.taken[-1]) if self.taken else edge
        if first_asserted != expected:
            raise Mismatch(f"{self.name} response taken at edge {taken_at}: first asserted at edge {first_asserted}, "
                           f"expected {expected} for an access taken at edge {request} that executes at edge {edge}")
        self.executed.append(edge)
        self.taken.append(taken_at)
        return edge


def read_trace(path):
    """Trace events in the order the model takes them. A register access is dated by the cycle after the edge at
    which it executes, the first cycle that sees it."""
    events = []
    writes, reads = ChannelOrder("B"), ChannelOrder("R")
    for number, line in enumerate(open(path)):
        parts = line.split()
        if len(parts) < 2:
            continue
        cycle, kind = int(parts[0]), parts[1]
        fields = [int(x, 16) for x in parts[2:]]
        if kind in ("AXW", "AXR"):
            if len(fields) != (6 if kind == "AXW" else 5):
                raise Mismatch(f"trace line {number + 1}: {kind} without the edges of its handshakes: {line.strip()}")
            request = max(fields[3], fields[4]) if kind == "AXW" else fields[3]
            channel = writes if kind == "AXW" else reads
            cycle = channel.execute(cycle, request, fields[-1]) + 1
            fields = fields[:3]
        if kind == "AXW" and fields[0] == pm.CTRL and fields[1] & 3:
            # A soft reset that is set sorts after the other transfers of its cycle, a release before the streams.
            # The bit is already 1 in that cycle, so the LLR beats of the cycle are ignored (see on_llr).
            kind = "AXWC"
        events.append((cycle, ORDER.get(kind, len(ORDER)), number, kind, fields))
    events.sort()
    return events


unpack_user = pm.unpack_packed_user


class Checker:
    def __init__(self, folder, trace, cfg):
        self.name = os.path.basename(os.path.normpath(folder))
        self.folder = folder
        self.cfg = cfg
        self.plus = read_args(folder)
        self.seed = self.plus.get("SEED", self.plus.get("verilator+seed", "?"))
        self.trace = read_trace(trace)
        self.dec_srst_set = {cycle for cycle, _, _, kind, fields in self.trace if kind == "AXWC" and fields[1] & 2}
        # A TBL_DATA read and write in one cycle both use the old index, which then advances by two
        table_cycles = [{cycle for cycle, _, _, what, fields in self.trace if what == kind and fields[0] == pm.TBL_DATA}
                        for kind in ("AXR", "AXW")]
        self.table_pairs = table_cycles[0] & table_cycles[1]
        self.enc = pm.EncoderPath(cfg)
        self.dec = pm.DecoderPath(cfg)
        self.regs = pm.Registers(cfg, [self.enc, self.dec])
        self.deferred = []
        self.cstall = set()
        self.coded_low = set()  # coded TREADY low, with or without a beat waiting
        self.dstall = set()
        self.resets = []
        self.reset_levels = []  # (cycle, rst_n) at each change
        self.coded_beats = 0
        self.dec_beats = 0
        self.latency_checked = 0
        self.latency_checked_dec = 0
        self.clean_checked = 0
        self.sent = {}  # tag -> information bits of every coded frame with that tag, by step
        self.traced = {}  # record -> {step: [u, v]} as taken from coded out
        self.syndrome_checked = 0
        self.probed = []  # (step, u, v) of every unpunctured step seen at the probe
        self.chains_by_rate = [0, 0, 0, 0]
        self.port_delays_checked = 0
        self.totals = [0] * pm.NUM_CNT
        self.stats = {}
        self.irq_levels = []  # (cycle, level) at every irq pin change
        self.enables = []     # (cycle, IRQ_ENABLE) from which each value holds
        self.dec.planned_cuts = sorted(self.dec_srst_set | {cycle for cycle, _, _, kind, fields in self.trace
                                                            if kind == "RST" and fields[0] == 0})

    def fail(self, cycle, what, expected, got):
        raise Mismatch(f"{self.name} seed {self.seed} cycle {cycle}: {what}: expected {expected}, got {got}")

    def defer(self, cycle, what, check):
        self.deferred.append((cycle, what, check))

    def on_llr(self, cycle, fields):
        if cycle not in self.dec_srst_set:
            self.dec.llr(cycle, *fields[:3])

    # host
    def on_axw(self, cycle, addr, data, resp):
        enable = self.regs.irq_enable
        result = self.regs.write(cycle, addr, data)
        if self.regs.irq_enable != enable:
            self.enables.append((cycle, self.regs.irq_enable))
        if addr == pm.TBL_DATA and cycle in self.table_pairs:
            index = (self.regs.tbl_addr + 1) & 0xFFFF
            self.regs.tbl_addr = (self.regs.tbl_addr & 0x10000) | index
        if isinstance(result, tuple):
            _, on_okay, on_error = result
            (on_okay if resp == pm.OKAY else on_error)()
            return
        if result != resp:
            self.fail(cycle, f"write {addr:03x} <- {data:08x} response", result, resp)

    def on_axr(self, cycle, addr, data, resp):
        regs, cfg = self.regs, self.cfg
        exact = {pm.ID: pm.ID_VALUE, pm.VERSION: pm.VERSION_VALUE, pm.BUILD0: cfg.build0, pm.BUILD1: cfg.build1,
                 pm.LAT_DEC: cfg.dec_latency, pm.LAT_DEC_PORT_REG: cfg.lat_dec_port, pm.LAT_ENC_REG: pm.LAT_ENC,
                 pm.CTRL: regs.ctrl, pm.DEC_CFG: regs.active | regs.offset << 8, pm.IRQ_ENABLE: regs.irq_enable,
                 pm.ENC_DESC_LEN: regs.desc_len[0], pm.DEC_DESC_LEN: regs.desc_len[1], pm.TBL_ADDR: regs.tbl_addr}
        what = f"read {addr:03x}"
        if addr in exact:
            if (data, resp) != (exact[addr], pm.OKAY):
                self.fail(cycle, what, f"{exact[addr]:08x}/{pm.OKAY}", f"{data:08x}/{resp}")
            return
        if addr == pm.TBL_DATA:
            index = regs.tbl_addr
            value, expected_resp = regs.tbl_read()
            if cycle in self.table_pairs:
                regs.tbl_addr = index
            slot, word = index >> 16 & 1, index & 0xFFFF
            if expected_resp is None:
                if data != 0:
                    self.fail(cycle, what + " (reserved index)", "00000000", f"{data:08x}")
            elif word not in regs.slot_words[slot]:
                # The table RAM is not cleared, so a word not written since power-up reads any value
                if resp != pm.OKAY:
                    self.fail(cycle, what + f" (word {word:03x} of slot {slot}, not written since reset)",
                              pm.OKAY, resp)
            elif (data, resp) != (value, expected_resp):
                self.fail(cycle, what, f"{value:08x}/{expected_resp}", f"{data:08x}/{resp}")
            return
        if resp != pm.OKAY and addr not in (pm.ENC_DESC_PUSH, pm.DEC_DESC_PUSH, pm.ENC_CMPL_POP,
                                            pm.DEC_CMPL_POP, pm.TBL_COMMIT):
            if self.readable(addr):
                self.fail(cycle, what + " response", pm.OKAY, resp)
        if not self.readable(addr):
            if data != 0 or (resp != pm.SLVERR and addr not in (pm.ENC_DESC_PUSH, pm.DEC_DESC_PUSH,
                                                                pm.ENC_CMPL_POP, pm.DEC_CMPL_POP, pm.TBL_COMMIT)):
                self.fail(cycle, what + " (unlisted)", "00000000/2", f"{data:08x}/{resp}")
            return
        if pm.COUNTERS <= addr < pm.COUNTERS + 4 * pm.NUM_CNT:
            index = (addr - pm.COUNTERS) // 4
            log = regs.counters[index]
            self.defer(cycle, what + f" (counter {index})", lambda log=log: self.window_check(log, cycle, data))
            return

        # A read returns what the register holds in the cycle that ends at the edge at which it executes.
        if addr == pm.IRQ_STATUS:
            def irq_check(irq=regs.irq):
                for bit in range(pm.IRQ_W):
                    low, high = irq[bit].window(cycle - 1)
                    if (data >> bit) & 1 not in {int(low > 0), int(high > 0)}:
                        return False, f"bit {bit} = {int(high > 0)}", f"{data:08x}"
                return True, None, None
            self.defer(cycle, what + " (IRQ_STATUS)", irq_check)
            return
        if addr in (pm.ENC_Q_STATUS, pm.DEC_Q_STATUS):
            path_index = int(addr == pm.DEC_Q_STATUS)
            path = regs.paths[path_index]
            free = cfg.cmpl_depth - regs.reserved[path_index]
            if (data >> 8) & 0xFF != free:
                self.fail(cycle, what + " free completion entries", free, (data >> 8) & 0xFF)
            head = path.head_record()
            self.defer(cycle, what + " head ready", lambda head=head: self.ready_check(head, cycle, data >> 16 & 1))
            if path_index:
                def queued_check(count=len(path.queue), taken=list(path.taken)):
                    expected = path.queued(count, taken, cycle)
                    return data & 0xFF == expected, expected, data & 0xFF
                self.defer(cycle, what + " queued descriptors", queued_check)
            elif not path.pending() and data & 0xFF:
                self.fail(cycle, what + " queued descriptors", 0, data & 0xFF)
            return
        if addr in (pm.ENC_CMPL_W0, pm.ENC_CMPL_W1, pm.DEC_CMPL_W0, pm.DEC_CMPL_W1, pm.DEC_CMPL_W2, pm.DEC_CMPL_W3):
            path_index = int(addr >= pm.DEC_CMPL_W0)
            word = (addr - (pm.DEC_CMPL_W0 if path_index else pm.ENC_CMPL_W0)) // 4
            head = regs.paths[path_index].head_record()
            self.defer(cycle, what, lambda head=head: self.record_read_check(head, cycle, word, data))
            return
        if addr == pm.TBL_STATUS:
            expected = regs.slot_valid[0] | regs.slot_valid[1] << 1 | regs.slot_gen[0] << 8 | regs.slot_gen[1] << 16
            for slot in (0, 1):
                expected |= int(regs.slot_busy(slot, cycle)) << (2 + slot)
            mask = 0xFFFF0F
            if data & mask != expected:
                self.fail(cycle, what + " (TBL_STATUS)", f"{expected:08x}", f"{data & mask:08x}")
            return

    def on_irq(self, cycle, level):
        self.irq_levels.append((cycle, level))

    def check_irq(self, last_cycle):
        """The irq pin in every cycle against IRQ_STATUS AND IRQ_ENABLE of IRQ_LAG cycles before."""
        epochs = self.regs.epochs
        points = {0}
        for cycle, _ in self.irq_levels + self.enables + self.reset_levels:
            points |= {cycle, cycle + IRQ_LAG}
        for start, _, irq in epochs:
            points |= {start, start + IRQ_LAG}
            for log in irq:
                for first, _, final in log.events:
                    points |= {first, first + IRQ_LAG, final + 1, final + 1 + IRQ_LAG}
                for cycle in log.clears:
                    points |= {cycle, cycle + IRQ_LAG}

        def level_at(history, cycle, default):
            return next((value for when, value in reversed(history) if when <= cycle), default)

        def expected(cycle):
            start, _, irq = next((e for e in reversed(epochs) if e[0] <= cycle), epochs[0])
            enable = level_at([e for e in self.enables if e[0] >= start], cycle, 0)
            windows = [irq[bit].window(cycle) for bit in range(pm.IRQ_W) if enable >> bit & 1]
            return any(low > 0 for low, _ in windows), any(high > 0 for _, high in windows)

        for cycle in sorted(p for p in points if 0 <= p <= last_cycle):
            level = level_at(self.irq_levels, cycle, 0)
            # The pin's flop is reset asynchronously, so it is low in every cycle with rst_n low
            if not level_at(self.reset_levels, cycle, 1):
                if level:
                    self.fail(cycle, "irq pin while rst_n is low", 0, 1)
                continue
            states = [expected(cycle - IRQ_LAG)]
            if level and not any(could for _, could in states):
                self.fail(cycle, "irq pin with no enabled IRQ_STATUS bit set", 0, 1)
            if not level and all(must for must, _ in states):
                self.fail(cycle, "irq pin with an enabled IRQ_STATUS bit set", 1, 0)

    def readable(self, addr):
        return (addr in (pm.ID, pm.VERSION, pm.BUILD0, pm.BUILD1, pm.CTRL, pm.DEC_CFG, pm.IRQ_STATUS, pm.IRQ_ENABLE,
                         pm.LAT_DEC, pm.LAT_DEC_PORT_REG, pm.LAT_ENC_REG, pm.ENC_DESC_LEN, pm.ENC_Q_STATUS,
                         pm.ENC_CMPL_W0, pm.ENC_CMPL_W1, pm.DEC_DESC_LEN, pm.DEC_Q_STATUS, pm.DEC_CMPL_W0,
                         pm.DEC_CMPL_W1, pm.DEC_CMPL_W2, pm.DEC_CMPL_W3, pm.TBL_ADDR, pm.TBL_DATA, pm.TBL_STATUS)
                or pm.COUNTERS <= addr < pm.COUNTERS + 4 * pm.NUM_CNT)

    @staticmethod
    def window_check(log, cycle, data):
        low, high = log.window(cycle - 1)
        if low != high:
            return low <= data <= high, f"{low}..{high}", data
        return data == low & 0xFFFFFFFF, low & 0xFFFFFFFF, data

    def record_check(self, record, word, data):
        expected = record.words()[word]
        return data == expected, f"{expected:08x}", f"{data:08x}"

    @staticmethod
    def ready_state(record, cycle):
        """Head ready as a read in `cycle` finds it. A record that completes in cycle c shows from c + 1, and a
        read returns the cycle before its own."""
        return int(record is not None and record.done_cycle is not None and record.done_cycle <= cycle - 2)

    def ready_check(self, record, cycle, got):
        expected = self.ready_state(record, cycle)
        if expected == got:
            return True, None, None
        tag = f" (record tag {record.desc.tag:04x})" if record else ""
        return False, f"{expected}{tag}", got

    def record_read_check(self, record, cycle, word, data):
        if not self.ready_state(record, cycle):
            return data == 0, "00000000 (no record ready)", f"{data:08x}"
        ok, expected, got = self.record_check(record, word, data)
        return ok, f"{expected} (record tag {record.desc.tag:04x})", got

    # encoder
    def on_info(self, cycle, tdata, tuser, tlast):
        if self.enc.in_reset:
            self.fail(cycle, "information beat taken in encoder soft reset", "none", "beat")
        try:
            self.enc.info(cycle, tdata, tuser, tlast)
        except pm.ModelError as error:
            self.fail(cycle, str(error), "no beat", f"INFO {tdata:x}")

    def on_coded(self, cycle, tdata, tuser, tlast):
        cfg = self.cfg
        if self.enc.in_reset:
            self.fail(cycle, "coded beat in encoder soft reset", "none", "beat")
        user = unpack_user(tuser)
        count = 1 if user["partial"] else 2
        if user["partial"] and (user["sof"][1] or user["eof"][1] or user["mrk"][1] or user["tag"][1]):
            self.fail(cycle, "partial beat with flags in half 1", 0, f"tuser {tuser:010x}")
        if tlast != (user["eof"][0] | user["eof"][1]):
            self.fail(cycle, "TLAST against eof", user["eof"][0] | user["eof"][1], tlast)
        last_half = None
        ended = 0
        for h in range(count):
            if not self.enc.halves:
                self.fail(cycle, f"coded half {h} with no step behind it", "nothing", f"{tdata:x}")
            half = self.enc.halves.pop(0)
            data = (tdata >> (h * cfg.lanes)) & cfg.lane_mask
            got = (data, user["sof"][h], user["eof"][h], user["mrk"][h], user["tag"][h])
            want = (half.data, half.sof, half.eof, half.mrk, half.tag if half.sof else 0)
            if got != want:
                desc = half.record.desc
                self.fail(cycle, f"coded half {h} (frame tag {desc.tag:04x} step {half.step})",
                          "data %x sof %d eof %d mrk %d tag %x" % want, "data %x sof %d eof %d mrk %d tag %x" % got)
            self.enc.half_taken(cycle, half, second=ended > 0)
            ended += half.eof
            halves = self.traced.setdefault(id(half.record), (half.record, {}))[1].setdefault(half.step, [])
            halves.append(data)
            if half.first:
                if half.step == 0:
                    self.sent.setdefault(half.record.desc.tag, []).append({})
                self.sent[half.record.desc.tag][-1][half.step] = half.data
            last_half = half
        self.coded_beats += 1

        # latency of a beat completed by an information step
        if last_half.info_cycle is not None:
            start = last_half.info_cycle
            if not any(c in self.coded_low for c in range(start - pm.READY_AHEAD, cycle)):
                self.latency_checked += 1
                expected = pm.LAT_ENC + (1 if user["partial"] else 0)
                if cycle - start != expected:
                    self.fail(cycle, f"encoder latency from the info beat at {start}", expected, cycle - start)

        # flush only when the next step is not ready
        # A half beat flushed during a stall waits behind the stalled beat, so its flush cycle is not seen.
        start = last_half.info_cycle - 1 if last_half.info_cycle is not None else cycle - 16
        stalled = any(c in self.coded_low for c in range(start, cycle))
        if user["partial"] and self.enc.halves and not stalled:
            shown = cycle
            while shown - 1 in self.cstall:
                shown -= 1
            following = self.enc.halves[0]
            if following.info_cycle is not None and following.info_cycle + pm.LAT_ENC <= shown:
                self.fail(cycle, "partial beat flushed while the next step was ready",
                          f"next step from info beat at {following.info_cycle}", "partial beat")

    def on_cstep(self, cycle, u, v, flags):
        """Unpunctured step at the encoder probe, in the model's step order."""
        if not self.enc.steps:
            if cycle <= self.enc.cut_cycle + PROBE_SLACK:
                return
            self.fail(cycle, "encoder step at the probe with no step behind it", "nothing", f"CSTEP {u:x} {v:x}")
        step = self.enc.steps.pop(0)
        want = (step.u, step.v, step.flags & 0x1F)
        got = (u, v, flags & 0x1F)
        if step.index == 0 and step.record.desc.fresh:
            want += (1,)
            got += ((flags >> 5) & 1,)
        if got != want:
            self.fail(cycle, f"encoder step (frame tag {step.record.desc.tag:04x} step {step.index})",
                      "u %x v %x first/last/tail/term/marker %02x" % want[:3], "u %x v %x flags %02x" % (u, v, flags))
        self.probed.append((step, u, v))

    def throughput(self):
        """INFO handshakes follow each other with no idle step other than tails and fill."""
        if self.plus.get("INFO_GAP_PCT", "0") not in ("0", ""):
            return
        beats = read_stream(os.path.join(self.folder, "info.txt"))
        log = self.enc.info_log
        if len(log) != len(beats):
            return
        checked = 0
        late = 0
        for i in range(1, len(log)):
            entry, before = log[i], log[i - 1]
            offer = before["cycle"] + 1 + beats[i][0]
            ready = max(offer, before["cycle"] + 1 + entry["nondata"])
            if entry["irregular"] or entry["push"] is None:
                continue
            if entry["push"] >= ready - PUSH_MARGIN and entry["cycle"] != ready:
                late += 1
                continue
            if any(before["cycle"] - 16 <= c <= entry["cycle"] + pm.LAT_ENC for c in self.coded_low):
                continue
            if any(before["cycle"] - 16 <= c <= entry["cycle"] for c in self.resets):
                continue
            checked += 1
            if entry["cycle"] != ready:
                self.fail(entry["cycle"], f"info beat {i} handshake (previous at {before['cycle']}, "
                          f"{entry['nondata']} tail or fill steps between)", ready, entry["cycle"])
        self.stats["throughput_checked"] = checked
        self.stats["late_pushes"] = late

    # resets
    def on_rst(self, cycle, level):
        self.resets.append(cycle)
        self.reset_levels.append((cycle, level))
        if level == 0:
            self.enc.hard_reset(cycle)
            self.dec.hard_reset(cycle)
            self.regs.hold(cycle)
            self.enables.append((cycle, 0))
        else:
            self.dec.rst_release(cycle)
            self.regs.release(cycle)

    # decoder
    def describe_step(self, step):
        if step is None:
            return "none"
        frame = step.frame if hasattr(step, "frame") else step
        if hasattr(step, "frame"):
            return (f"frame tag {frame.desc.tag:04x} step {step.index}, last LLR at {step.arrival}, "
                    f"nominal slot {step.nominal}, slot {step.slot}")
        return f"closing beat of frame tag {frame.desc.tag:04x}"

    def check_clean(self):
        used = {}
        for frame in self.dec.frames:
            tag = frame.desc.tag
            copies = self.sent.get(tag, [])
            index = used.get(tag, 0)
            used[tag] = index + 1
            if index >= len(copies):
                continue
            sent = copies[index]
            for step in frame.steps:
                if step.index in sent and pm.pack_bits(step.hard_u) != sent[step.index]:
                    self.fail(step.slot, f"clean loopback: model decision of {self.describe_step(step)}",
                              f"{sent[step.index]:x} as sent", f"{pm.pack_bits(step.hard_u):x}")
            record = frame.record
            if frame.end_cycle is not None and not record.status & pm.ST_ERRORS and (record.corrected or record.unsat):
                self.fail(record.done_cycle, f"clean loopback: model record of frame tag {tag:04x}",
                          "0 corrected, 0 unsatisfied", f"{record.corrected}, {record.unsat}")
            self.clean_checked += 1

    def check_decoded(self):
        expected = self.dec.expected
        got = self.dec.beats
        windows = []
        for i, beat in enumerate(expected):
            cycle, tdata, tuser, tlast, earliest, source, closing, _ = beat
            windows.append((earliest, cycle))
            if i >= len(got):
                self.fail(cycle, f"decoded beat {i} ({self.describe_step(source)})",
                          f"DEC {tdata:x} {tuser:x} {tlast}", "end of trace")
            when, data, user, last = got[i]
            if (when, data, user, last) != (cycle, tdata, tuser, tlast):
                self.fail(when, f"decoded beat {i} ({self.describe_step(source)})",
                          f"{cycle}: DEC {tdata:x} {tuser:x} {tlast}", f"{when}: DEC {data:x} {user:x} {last}")
            if not closing and (tuser >> 3) & 0xFFF < pm.WAIT_MAX:
                self.latency_checked_dec += 1
        if len(got) > len(expected):
            when, data, user, last = got[len(expected)]
            self.fail(when, f"decoded beat {len(expected)}", "no beat", f"DEC {data:x} {user:x} {last}")
        self.dec_beats = len(got)

        # port delay of every data beat, from its LLR beat to its first offer, against the wait it reports
        previous = -1
        for (when, _, user, _), beat in zip(got, expected):
            offered = when
            while offered - 1 > previous and offered - 1 in self.dstall:
                offered -= 1
            previous = when
            source, closing = beat[5], beat[6]
            wait = (user >> 3) & 0xFFF
            if closing or wait >= pm.WAIT_MAX:
                continue
            if offered - source.reference != self.cfg.lat_dec_port + wait:
                self.fail(when, f"port delay of the decoded beat of {self.describe_step(source)}, first offered "
                          f"at {offered}", f"LAT_DEC_PORT {self.cfg.lat_dec_port} + wait {wait}",
                          offered - source.reference)
            self.port_delays_checked += 1

        # a noiseless loopback decodes to exactly the information sent, with nothing to correct
        clean = self.plus.get("LOOPBACK") == "1" and self.plus.get("SIGMA_MILLI", "0") == "0"
        if clean:
            self.check_clean()

        # a stall only while a beat is presented, or before a reset that flushes the beat
        stalls = sorted(self.dstall)
        cuts = [cut for cut, _ in self.dec.cuts]
        index = 0
        for cycle in stalls:
            while index < len(windows) and windows[index][1] < cycle:
                index += 1
            if index < len(windows) and windows[index][0] <= cycle < windows[index][1]:
                continue
            following = windows[index][0] if index < len(windows) else float("inf")
            if any(cycle <= cut <= following for cut in cuts):
                continue
            self.fail(cycle, "DSTALL with no decoded beat presented", "TVALID low", "DSTALL")

        # decoder pushes against the queue count they found
        for cycle, queued, taken, accepted in self.regs.full_pushes:
            full = self.dec.queued(queued, taken, cycle) >= self.cfg.dec_desc_depth
            if accepted == full:
                self.fail(cycle, "decoder descriptor push with " + ("a full" if full else "room in the") + " queue",
                          "SLVERR" if full else "OKAY", "OKAY" if accepted else "SLVERR")

    def full_rate(self):
        """Traffic at full line rate: no idle step but tails, and every beat exactly LAT_DEC_PORT after its LLRs.

        With +BURSTS=1 the line-rate traffic comes in bursts, so a step must take the slot right after the
        previous step only when its last LLR was in by then. +LOST=n expects exactly n lost descriptors, each of
        which may hold one slot.
        """
        bursts = self.plus.get("BURSTS") == "1"
        lost = int(self.plus.get("LOST", "0"))
        if self.dec.gaps:
            self.fail(0, f"UNDERRUN events at full line rate (first before {self.describe_step(self.dec.gaps[0])})", 0,
                      len(self.dec.gaps))
        for counter, name, allowed in ((pm.CNT_OVERRUN, "OVERRUN", 0), (pm.CNT_NO_DESC, "NO_DESC", 0),
                                       (pm.CNT_DEC_LOST, "DEC_LOST", lost)):
            if self.totals[counter] != allowed:
                self.fail(0, f"{name} events at full line rate", allowed, self.totals[counter])
        for frame in self.dec.frames:
            if frame.record.status & pm.ST_ERRORS:
                self.fail(frame.record.done_cycle, f"record of frame tag {frame.desc.tag:04x} at full line rate",
                          "no error", f"status {frame.record.status:03x}")
        if self.stats.get("late_pushes"):
            self.fail(0, "information beats held back by a late descriptor push (scenario too tight)", 0,
                      self.stats["late_pushes"])
        if self.stats.get("throughput_checked", 0) < len(self.enc.info_log) - 1:
            self.fail(0, "information beats checked for throughput", len(self.enc.info_log) - 1,
                      self.stats.get("throughput_checked", 0))

        # Steps enter the decoder one per cycle across frame boundaries. A lost descriptor may hold one slot
        # for its comparison, and the steps behind it then carry that slot in their wait.
        lost_slots = {record.done_cycle - pm.LOST_DONE for record in self.dec.records_seen
                      if record.status & pm.ST_LOST}
        steps = sorted((step for frame in self.dec.frames for step in frame.steps), key=lambda step: step.slot)
        owed = {}
        carried = 0
        for before, after in zip([None] + steps, steps):
            idle = [] if before is None else list(range(before.slot + 1, after.slot))
            if before is None or (bursts and after.arrival > before.slot + 1):
                carried = min(after.slot - after.nominal, sum(1 for slot in idle if slot in lost_slots))
            elif any(slot not in lost_slots for slot in idle):
                self.fail(after.slot + pm.HEAD, f"decoder entry of {self.describe_step(after)}",
                          f"slot {before.slot + 1}, right after {self.describe_step(before)}", f"slot {after.slot}")
            else:
                carried += len(idle)
            owed[id(after)] = carried

        # every data beat leaves exactly LAT_DEC_PORT after its LLR beat, plus the slots lost descriptors took
        for when, tdata, tuser, tlast, earliest, source, closing, _ in self.dec.expected:
            if closing:
                self.fail(when, "closing beat at full line rate", "none", self.describe_step(source))
            wait = owed.get(id(source), 0)
            if when - source.reference != self.cfg.lat_dec_port + wait or (tuser >> 3) & 0xFFF != wait:
                self.fail(when, f"decoded beat of {self.describe_step(source)}",
                          f"LAT_DEC_PORT {self.cfg.lat_dec_port} + {wait} and wait {wait}",
                          f"{when - source.reference} and wait {(tuser >> 3) & 0xFFF}")
        self.stats["full_rate_steps"] = len(steps)

    def check_syndromes(self):
        """Zero syndrome, by galois, of every complete chain: rate-1/2 chains on coded out, and every chain
        at the encoder probe, whatever its rates."""
        chain = []
        for record, halves in self.traced.values():
            if record.desc.fresh:
                chain = []
            chain.append((record, halves))
            if not record.desc.term:
                continue
            usable = all(r.desc.rate == 0 and not r.status & pm.ST_ABORTED for r, _ in chain) and chain[0][0].desc.fresh
            steps = [h.get(step, []) for _, h in chain for step in range(len(h))]
            if usable and steps and all(len(step) == 2 for step in steps):
                u, v = frame_bits(dict(enumerate(steps)), len(steps), self.cfg.lanes)
                bad = check_galois.check_frame(record.desc.code, u, v, terminated=True)
                self.syndrome_checked += 1
                if bad:
                    self.fail(0, f"parity checks of the coded rate-1/2 chain ending with tag {record.desc.tag:04x} "
                              "(galois)", "zero syndrome", f"{len(bad)} unsatisfied, first (check, lane) {bad[0]}")
            chain = []

        # chains at the probe, grouped by frame in step order
        frames = {}
        for step, u, v in self.probed:
            frames.setdefault(id(step.record), (step.record, []))[1].append((step.index, u, v))
        chain = []
        for record, steps in frames.values():
            if record.desc.fresh:
                chain = []
            chain.append((record, steps))
            if not record.desc.term:
                continue
            whole = all(not r.status & pm.ST_ABORTED and r.steps and [i for i, _, _ in st] == list(range(r.steps))
                        for r, st in chain)
            if whole and chain[0][0].desc.fresh:
                rows = [(u, v) for _, st in chain for _, u, v in st]
                u, v = frame_bits(rows, len(rows), self.cfg.lanes)
                bad = check_galois.check_frame(record.desc.code, u, v, terminated=True)
                if bad:
                    self.fail(0, f"parity checks of the chain ending with tag {record.desc.tag:04x} at the encoder "
                              "probe (galois)", "zero syndrome", f"{len(bad)} unsatisfied, first (check, lane) {bad[0]}")
                for rate in {r.desc.rate for r, _ in chain}:
                    self.chains_by_rate[rate] += 1
            chain = []

    def check_planned_pushes(self):
        """A scenario may list decoder pushes by tag with the edge at which each must execute and the cycle of the
        beat with its frame start, so that a change of host or stream timing cannot leave the case untested."""
        path = os.path.join(self.folder, "pushes.txt")
        if not os.path.exists(path):
            return
        executed = {fields[1] >> 16: cycle - 1 for cycle, _, _, kind, fields in self.trace
                    if kind == "AXW" and fields[0] == pm.DEC_DESC_PUSH}
        starts = {}
        for cycle, _, _, kind, fields in self.trace:
            if kind == "LLR":
                user = unpack_user(fields[1])
                for half in range(1 if user["partial"] else 2):
                    if user["sof"][half]:
                        starts.setdefault(user["tag"][half], cycle)
        for line in open(path):
            words = line.split("#")[0].split()
            if not words:
                continue
            if len(words) != 3:
                self.fail(0, f"{path}: line", "tag, edge and first beat", line.strip())
            tag, edge, beat = int(words[0], 16), int(words[1]), int(words[2])
            if executed.get(tag) != edge:
                self.fail(edge, f"planned edge of the push of tag {tag:04x}", edge, executed.get(tag))
            if starts.get(tag) != beat:
                self.fail(beat, f"planned first beat of the frame of tag {tag:04x}", beat, starts.get(tag))

    def log_events(self):
        for path in (self.enc, self.dec):
            for event in path.events:
                self.regs.event(*event)
                self.totals[event[1]] += event[2] if len(event) > 2 else 1
            path.events.clear()

    def handler_table(self, handlers):
        """Trace line handlers by kind; a derived checker may add kinds or wrap these."""
        return handlers

    def run(self):
        handlers = {
            "AXW": lambda c, f: self.on_axw(c, *f[:3]),
            "AXWC": lambda c, f: self.on_axw(c, *f[:3]),
            "AXR": lambda c, f: self.on_axr(c, *f[:3]),
            "INFO": lambda c, f: self.on_info(c, *f[:3]),
            "CODED": lambda c, f: self.on_coded(c, *f[:3]),
            "CSTEP": lambda c, f: self.on_cstep(c, *f[:3]),
            "CSTALL": lambda c, f: None,
            "CLOW": lambda c, f: None,
            "LLR": self.on_llr,
            "DEC": lambda c, f: self.dec.decoded(c, *f[:3]),
            "DSTALL": lambda c, f: None,
            "RST": lambda c, f: self.on_rst(c, f[0]),
            "IRQ": lambda c, f: self.on_irq(c, f[0]),
            "EV": lambda c, f: None,
        }
        handlers = self.handler_table(handlers)
        self.check_planned_pushes()
        for cycle, _, _, kind, fields in self.trace:
            if kind == "CSTALL":
                self.cstall.add(cycle)
                self.coded_low.add(cycle)
            elif kind == "CLOW":
                self.coded_low.add(cycle)
            elif kind == "DSTALL":
                self.dstall.add(cycle)
        for cycle, _, _, kind, fields in self.trace:
            handler = handlers.get(kind)
            if handler is None:
                self.fail(cycle, "unknown trace line", "known kind", kind)

            # What the trace so far decides: encoder completions that no reset can overtake, and frame-start
            # comparisons whose slots see only pushes already traced. A push dated by cycle c executed at c - 1.
            self.enc.release(cycle - 1)
            self.dec.advance(cycle - 2)
            self.log_events()
            try:
                handler(cycle, fields)
            except pm.ModelError as error:
                self.fail(cycle, str(error), "-", kind)
            self.log_events()
        self.enc.settle()
        self.dec.advance(float("inf"))
        self.log_events()
        last_cycle = self.trace[-1][0] if self.trace else 0
        if self.enc.halves and not self.enc.in_reset:
            half = self.enc.halves[0]
            self.fail(last_cycle, f"coded stream ended before frame tag {half.record.desc.tag:04x} step {half.step}",
                      f"{len(self.enc.halves)} more halves", "end of trace")
        if self.enc.steps and not self.enc.in_reset:
            step = self.enc.steps[0]
            self.fail(last_cycle, f"encoder probe ended before frame tag {step.record.desc.tag:04x} step {step.index}",
                      f"{len(self.enc.steps)} more steps", "end of trace")
        self.throughput()
        self.check_syndromes()
        self.dec.finish(self)
        self.regs.count_frames()
        self.check_decoded()
        if self.plus.get("THROUGHPUT") == "1":
            self.full_rate()
        self.check_irq(last_cycle)
        for cycle, what, check in sorted(self.deferred, key=lambda item: item[0]):
            ok, expected, got = check()
            if not ok:
                self.fail(cycle, what, expected, got)


def frame_bits(halves, steps, lanes):
    u = np.zeros((steps, lanes), dtype=np.uint8)
    v = np.zeros((steps, lanes), dtype=np.uint8)
    for step in range(steps):
        info, code = halves[step]
        u[step] = [(info >> lane) & 1 for lane in range(lanes)]
        v[step] = [(code >> lane) & 1 for lane in range(lanes)]
    return u, v


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("trace")
    parser.add_argument("--cfg", help="lanes,num_proc,m_max,t_max")
    args = parser.parse_args()
    cfg = pm.Config.parse(args.cfg) if args.cfg else scenario_config(args.scenario)
    try:
        checker = Checker(args.scenario, args.trace, cfg)
        checker.run()
    except Mismatch as error:
        print(f"FAIL {error}")
        return 1
    print(f"PASS {checker.name}: {checker.coded_beats} coded beats, {checker.latency_checked} encoder latencies, "
          f"{checker.dec_beats} decoded beats, {checker.latency_checked_dec} decoder latencies"
          + (f", {checker.clean_checked} clean frames" if checker.clean_checked else "")
          + f", {checker.port_delays_checked} port delays"
          + (f", {checker.stats['full_rate_steps']} steps at full rate" if "full_rate_steps" in checker.stats else "")
          + f", {checker.syndrome_checked} coded rate-1/2 chains and "
          + "/".join(map(str, checker.chains_by_rate)) + " probe chains by rate with zero syndrome")
    return 0


def scenario_config(folder):
    name = os.path.basename(os.path.normpath(folder))
    listing = os.path.join(os.path.dirname(os.path.normpath(folder)), "..", "scenarios.txt")
    if os.path.exists(listing):
        for line in open(listing):
            parts = line.split("#")[0].split()
            if parts and parts[0] == name:
                return pm.Config.parse(parts[1])
    return pm.Config.default()


if __name__ == "__main__":
    sys.exit(main())
