#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bist_model as bm  # noqa: E402
import check_trace as ct  # noqa: E402
import gng_model  # noqa: E402
import pfc_model as pm  # noqa: E402

# Probe lines sort with the port lines of the same stream
ct.ORDER.update({"TXI": ct.ORDER["INFO"], "TXC": ct.ORDER["CODED"], "RXL": ct.ORDER["LLR"]})

# Sample variance of the loopback noise against KSIGMA, as a wiring check on
# runs long enough for it
NOISE_TOLERANCE = 0.05
NOISE_MIN_SAMPLES = 4096

# A read or write takes effect one edge before its handshake is traced, and a
# settled value must hold over this many edges before it.
WINDOW = 6

# The specification names no edge for the seed load of a BIST_CTRL or
# BIST_GNG_SEED write. We take the edge after the one at which the write takes
# effect, and every looped beat checks the samples that follow from it.
GNG_LOAD_DELAY = 1


class BistChecker(ct.Checker):
    def __init__(self, folder, trace, cfg):
        super().__init__(folder, trace, cfg)
        self.config = dict(bm.CONFIG_RESET)
        self.prbs = bm.Checker(cfg.lanes)
        self.prbs_changed = -WINDOW - 1
        self.statistics = bm.Statistics(cfg.lanes)
        self.snapshots = [self.statistics.at(-1)]
        self.looped = []
        self.source = {}
        self.counts = {"TXI": 0, "TXC": 0, "RXL": 0, "ignored": 0, "snapshot reads": 0, "noisy": 0}
        self.noise = {"count": 0, "sum": 0, "squares": 0}
        self.final = None
        self.gng_table = gng_model.Table()
        self.gng = None  # (edge of the seed load, streams)
        self.noise_changed = -WINDOW - 1
        self.scales = [(-1, 0)]  # (edge, KSIGMA) from which each value holds
        self.snapshot_reads = {}
        self.differ = self.read_differ()

    def read_differ(self):
        """Registers whose snapshot reads must all differ, from the scenario's own list."""
        path = os.path.join(self.folder, "differ")
        if not os.path.exists(path):
            return []
        return [int(word, 16) for word in open(path).read().split()]

    def enabled(self, bit):
        return bool(self.config[bm.BIST_CTRL] & bit)

    # host
    def on_axw(self, cycle, addr, data, resp):
        if not bm.BIST_CTRL <= addr <= bm.BIST_CRC_DEC:
            before = self.regs.ctrl
            super().on_axw(cycle, addr, data, resp)
            if addr == pm.CTRL and self.regs.ctrl & ~before & 3:
                self.looped = []
            if addr == pm.CTRL and self.regs.ctrl & ~before & 2:
                self.prbs.close()
                self.prbs_changed = cycle
            return
        if addr in bm.CONFIG_RESET:
            expected = pm.OKAY if self.regs.ctrl & 3 == 3 else pm.SLVERR
        elif addr == bm.BIST_CLEAR:
            expected = pm.OKAY
        else:
            expected = pm.SLVERR
        if resp != expected:
            self.fail(cycle, f"write {addr:03x} <- {data:08x} response", expected, resp)
        if resp != pm.OKAY:
            return
        if addr == bm.BIST_CLEAR:
            self.statistics.clear(cycle - 1)
            return
        self.config[addr] = data & bm.CONFIG_MASK[addr]
        if addr in (bm.BIST_CTRL, bm.BIST_GNG_SEED):
            self.seed_load(cycle - 1 + GNG_LOAD_DELAY)
        if addr == bm.BIST_LB_KSIGMA:
            self.scales.append((cycle - 1, self.config[addr]))
        if addr == bm.BIST_CTRL and not data & bm.CHK_EN:
            self.prbs.close()
            self.prbs_changed = cycle

    def on_axr(self, cycle, addr, data, resp):
        if not bm.BIST_CTRL <= addr <= bm.BIST_CRC_DEC:
            super().on_axr(cycle, addr, data, resp)
            return
        what = f"read {addr:03x}"
        if addr in bm.CONFIG_RESET:
            expected = (self.config[addr], pm.OKAY)
        elif addr == bm.BIST_STATUS:
            self.take_snapshot(cycle)
            if resp != pm.OKAY:
                self.fail(cycle, what + " response", pm.OKAY, resp)
            if cycle - self.prbs_changed > WINDOW and data & 1 != int(self.prbs.open):
                self.fail(cycle, what + " CHK_IN_FRAME", int(self.prbs.open), data & 1)
            noise_valid = self.enabled(bm.NOISE_EN) and self.gng is not None
            if cycle - self.noise_changed > WINDOW + gng_model.FILL and data >> 1 & 1 != int(noise_valid):
                self.fail(cycle, what + " NOISE_VALID", int(noise_valid), data >> 1 & 1)
            if data & ~3:
                self.fail(cycle, what + " unused bits", 0, f"{data:08x}")
            return
        elif addr in bm.SNAPSHOT:
            self.counts["snapshot reads"] += 1
            matching = [snap for snap in self.snapshots if snap[addr] == data]
            if resp != pm.OKAY or not matching:
                values = "/".join(sorted({f"{snap[addr]:08x}" for snap in self.snapshots}))
                self.fail(cycle, what + " (snapshot)", f"{values}/{pm.OKAY}", f"{data:08x}/{resp}")
            self.snapshots = matching
            self.snapshot_reads.setdefault(addr, []).append(data)
            return
        else:
            expected = (0, pm.SLVERR)
        if (data, resp) != expected:
            self.fail(cycle, what, "%08x/%d" % expected, f"{data:08x}/{resp}")

    def take_snapshot(self, cycle):
        self.snapshots = []
        for edge in range(cycle - WINDOW, cycle + 1):
            values = self.statistics.at(edge)
            if values not in self.snapshots:
                self.snapshots.append(values)
        self.final = self.snapshots[-1]

    def on_rst(self, cycle, level):
        super().on_rst(cycle, level)
        if level == 0:
            self.config = dict(bm.CONFIG_RESET)
            self.prbs.close()
            self.prbs_changed = cycle
            self.statistics = bm.Statistics(self.cfg.lanes)
            self.snapshots = [self.statistics.at(-1)]
            self.looped = []
            self.gng = None
            self.noise_changed = cycle
            self.scales = [(cycle, 0)]

    # noise
    def seed_load(self, edge):
        """An accepted write to BIST_CTRL or BIST_GNG_SEED restarts the generator from the written seed."""
        seed = self.config[bm.BIST_GNG_SEED]
        self.gng = (edge, gng_model.Streams(self.gng_table, 2 * self.cfg.lanes, seed))
        self.noise_changed = edge

    def model_noise(self, edge):
        """Valid flag and samples of the noise register in the cycle before this edge."""
        if not self.enabled(bm.NOISE_EN):
            return False, None
        if self.gng is None:
            self.fail(edge, "noise samples", "a seed load by a BIST_CTRL or BIST_GNG_SEED write", "none since reset")
        load, streams = self.gng
        edges = edge - 1 - load
        if edges < gng_model.FILL:
            return False, None
        scale = [value for start, value in self.scales if start <= edge - 3][-1]
        uniforms = streams.uniforms(edges - (gng_model.FILL - 1))
        return True, [gng_model.sample(self.gng_table, uniform, scale) for uniform in uniforms]

    # streams
    def take(self, cycle, stream, tdata):
        if self.enabled(bm.CRC_EN):
            self.statistics.take(cycle, stream, tdata)

    def on_txi(self, cycle, fields):
        tdata, tuser, tlast = fields[:3]
        self.counts["TXI"] += 1
        self.take(cycle, "info", tdata)
        if not self.enabled(bm.PRBS_EN):
            return
        enc = self.enc
        if enc.dropping:
            expected = (0, 0, 1)
            where = "drop beat after an encoder soft reset"
        else:
            record = enc.current["record"] if enc.current else (enc.queue[0] if enc.queue else None)
            if record is None:
                self.fail(cycle, "PRBS source beat", "no beat without an encoder descriptor", f"TXI {tdata:x}")
            desc = record.desc
            index = enc.current["data"] if enc.current else 0
            key = id(record)
            if key not in self.source:
                self.source = {key: bm.Source(self.config[bm.BIST_CTRL] >> 8 & 3, self.config[bm.BIST_PRBS_SEED],
                                              self.config[bm.BIST_MARKER], self.cfg.lanes, desc.length, desc.tag)}
            expected = self.source[key].beat(index)
            where = f"PRBS source step {index} of frame tag {desc.tag:04x}"
        if (tdata, tuser & 1, tlast) != expected:
            self.fail(cycle, where, "TXI %x %x %x" % expected, f"TXI {tdata:x} {tuser & 1:x} {tlast:x}")
        self.base["INFO"](cycle, fields)

    def on_port_info(self, cycle, fields):
        if self.enabled(bm.PRBS_EN):
            self.fail(cycle, "information in taken while PRBS_EN is set", "s_info_tready low", f"INFO {fields[0]:x}")
        self.base["INFO"](cycle, fields)

    def on_txc(self, cycle, fields):
        tdata, tuser, tlast, noise_valid, noise = (list(fields) + [0, 0])[:5]
        self.counts["TXC"] += 1
        self.take(cycle, "coded", tdata)
        if not self.enabled(bm.LB_EN):
            return
        valid, samples = self.model_noise(cycle)
        if self.enabled(bm.NOISE_EN):
            probed = bm.noise_samples(noise, self.cfg.lanes) if noise_valid else None
            if (bool(noise_valid), probed) != (valid, samples):
                index = next((j for j in range(2 * self.cfg.lanes) if probed and samples and
                              probed[j] != samples[j]), None)
                detail = f" (first differing sample {index})" if index is not None else ""
                self.fail(cycle, f"u_bist.noise of a looped beat from seed {self.config[bm.BIST_GNG_SEED]:08x}"
                          + detail, f"{int(valid)} {samples}", f"{noise_valid} {probed}")
        if samples is not None:
            self.counts["noisy"] += 1
            self.noise["count"] += len(samples)
            self.noise["sum"] += sum(samples)
            self.noise["squares"] += sum(x * x for x in samples)
        llrs = bm.loopback_llrs(tdata, self.config[bm.BIST_LB_K], samples, self.cfg.lanes)

        # A beat taken while a soft reset is held is dropped. A reset that starts
        # clears the beats in flight in on_axw, which sorts after this beat's line.
        if not self.regs.ctrl & 3:
            self.looped.append((cycle + bm.D_LB, llrs, tuser, tlast))
        self.base["CODED"](cycle, fields[:3])

    def on_port_coded(self, cycle, fields):
        if self.enabled(bm.LB_EN):
            self.fail(cycle, "coded out transfer while LB_EN is set", "m_coded_tvalid low", f"CODED {fields[0]:x}")
        self.base["CODED"](cycle, fields)

    def on_rxl(self, cycle, fields):
        tdata, tuser, tlast = fields[:3]
        self.counts["RXL"] += 1
        self.take(cycle, "llr", tdata)
        if not self.enabled(bm.LB_EN):
            return
        if not self.looped:
            self.fail(cycle, "loopback LLR beat", "no beat (nothing on tx_coded)", f"RXL {tdata:x} {tuser:x}")
        due, llrs, user, last = self.looped.pop(0)
        if (cycle, tdata, tuser, tlast) != (due, llrs, user, last):
            self.fail(cycle, "loopback LLR beat", f"{due}: RXL {llrs:x} {user:x} {last:x}",
                      f"{cycle}: RXL {tdata:x} {tuser:x} {tlast:x}")
        self.base["LLR"](cycle, [self.valid_llrs(tdata, tuser)] + list(fields[1:]))

    def valid_llrs(self, tdata, tuser):
        """Half 1 of a partial beat carries looped-back LLRs that the input ignores."""
        if tuser & 1:
            return tdata & ((1 << (6 * self.cfg.lanes)) - 1)
        return tdata

    def on_port_llr(self, cycle, fields):
        if self.enabled(bm.LB_EN):
            self.counts["ignored"] += 1
            self.statistics.take(cycle, "ignored", 1)
            return
        self.base["LLR"](cycle, fields)

    def on_dec(self, cycle, fields):
        tdata, tuser, tlast = fields[:3]
        self.base["DEC"](cycle, fields)
        self.take(cycle, "dec", tdata)
        if not self.enabled(bm.CHK_EN):
            return
        was_open = self.prbs.open
        bits, errors, frames = self.prbs.beat(self.config[bm.BIST_CTRL] >> 8 & 3, self.config[bm.BIST_PRBS_SEED],
                                              tdata, tuser >> 15 & 0xFFFF, tuser >> 1 & 1, tuser >> 2 & 1, tlast,
                                              tuser >> 3 & 0xFFF)
        if was_open != self.prbs.open:
            self.prbs_changed = cycle
        for kind, value in (("bits", bits), ("errs", errors), ("frames", frames)):
            if value:
                self.statistics.take(cycle, kind, value)

    def handler_table(self, handlers):
        """Probe lines join the base handlers; port lines are checked against the mode first."""
        self.base = dict(handlers)
        handlers = dict(handlers)
        handlers.update({
            "TXI": self.on_txi,
            "TXC": self.on_txc,
            "RXL": self.on_rxl,
            "INFO": self.on_port_info,
            "CODED": self.on_port_coded,
            "LLR": self.on_port_llr,
            "DEC": self.on_dec,
        })
        return handlers

    # end of run
    def check_decoded(self):
        quiet = not self.enabled(bm.NOISE_EN) or self.config[bm.BIST_LB_KSIGMA] == 0
        if self.enabled(bm.LB_EN) and quiet:
            self.plus["LOOPBACK"] = "1"
            self.plus["SIGMA_MILLI"] = "0"
        super().check_decoded()

    def run(self):
        super().run()
        if self.looped and not self.regs.ctrl & 3:
            due, llrs, user, _ = self.looped[0]
            self.fail(due, "loopback LLR beat", f"RXL {llrs:x} {user:x}", "end of trace")
        for address in self.differ:
            values = self.snapshot_reads.get(address, [])
            if len(values) < 2 or len(set(values)) != len(values):
                self.fail(0, f"snapshot reads of {address:03x} in this scenario", "at least two, all different",
                          " ".join(f"{value:08x}" for value in values) or "none")
        if self.counts["TXI"] == 0 or self.counts["RXL"] == 0:
            self.fail(0, "probe lines in the trace", "TXI and RXL lines (+BIST_TRACE=1)", "none")
        if self.final is None or self.counts["snapshot reads"] < len(bm.SNAPSHOT):
            self.fail(0, "statistics read at the end", "BIST_STATUS and every snapshot register", "missing")
        if self.clean_checked and self.final[bm.BIST_CHK_ERRS_LO]:
            self.fail(0, "bit errors of a noiseless loopback", 0, self.final[bm.BIST_CHK_ERRS_LO])
        self.check_noise()

    def check_noise(self):
        """With noise on, nearly every looped beat meets valid samples of deviation KSIGMA (1/16 LLR units)."""
        if not (self.enabled(bm.LB_EN) and self.enabled(bm.NOISE_EN) and self.config[bm.BIST_LB_KSIGMA]):
            return
        if self.counts["noisy"] < 0.99 * self.counts["TXC"]:
            self.fail(0, "looped beats with valid noise", f"at least 99% of {self.counts['TXC']}", self.counts["noisy"])
        count = self.noise["count"]
        if count < NOISE_MIN_SAMPLES:
            return
        mean = self.noise["sum"] / count
        deviation = (self.noise["squares"] / count - mean * mean) ** 0.5
        target = self.config[bm.BIST_LB_KSIGMA] / 16
        self.stats["noise_deviation"] = deviation / target
        if abs(mean) > NOISE_TOLERANCE * target or abs(deviation / target - 1) > NOISE_TOLERANCE:
            self.fail(0, f"loopback noise over {count} samples (1/16 LLR units)",
                      f"mean 0, deviation {target:.1f} within {NOISE_TOLERANCE:.0%}",
                      f"mean {mean:.2f}, deviation {deviation:.2f}")

    def summary(self):
        final = self.final
        bits = final[bm.BIST_CHK_BITS_LO] | final[bm.BIST_CHK_BITS_HI] << 32
        errors = final[bm.BIST_CHK_ERRS_LO] | final[bm.BIST_CHK_ERRS_HI] << 32
        frames = final[bm.BIST_CHK_FRAMES_LO] | final[bm.BIST_CHK_FRAMES_HI] << 32
        return (f"{self.counts['TXI']} source steps, {self.coded_beats} coded beats, {self.dec_beats} decoded beats, "
                f"{self.latency_checked_dec} decoder latencies, {self.clean_checked} clean frames; checker "
                f"{bits} bits, {errors} errors, {frames} errored frames, {self.prbs.err_steps} err steps compared, "
                f"{self.prbs.closing_beats} closing beats skipped; {self.counts['ignored']} ignored LLR beats; "
                f"{self.counts['noisy']} beats with noise"
                + (f" (deviation {self.stats['noise_deviation']:.3f} of KSIGMA); " if "noise_deviation" in self.stats else "; ")
                + "".join(f"reads of {address:03x} " + " ".join(f"{value:08x}" for value in
                          self.snapshot_reads.get(address, [])) + "; " for address in self.differ)
                + f"{sum(self.chains_by_rate)} chains with zero syndrome at the encoder probe; "
                f"CRC info {final[bm.BIST_CRC_INFO]:08x} coded {final[bm.BIST_CRC_CODED]:08x} "
                f"LLR {final[bm.BIST_CRC_LLR]:08x} dec {final[bm.BIST_CRC_DEC]:08x}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("trace")
    parser.add_argument("--cfg", help="lanes,num_proc,m_max,t_max")
    args = parser.parse_args()
    cfg = pm.Config.parse(args.cfg) if args.cfg else ct.scenario_config(args.scenario)
    try:
        checker = BistChecker(args.scenario, args.trace, cfg)
        checker.run()
    except ct.Mismatch as error:
        print(f"FAIL {error}")
        return 1
    print(f"PASS {checker.name}: {checker.summary()}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
