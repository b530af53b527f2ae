#!/usr/bin/env python3
"""Cover points of the test plan: replayed from the traces of passing scenarios, or reported by passing SV tests."""
import argparse
import importlib.util
import sys
from collections import Counter, defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import check_trace as ct  # noqa: E402
import pfc_model as pm  # noqa: E402

RATES = ("1/2", "2/3", "3/4", "4/5")
LENGTH_LIMIT = (1 << 24) - 1
STALL_CLASSES = ((1, 1, "1 cycle"), (2, 9, "2 to 9 cycles"), (10, 99, "10 to 99 cycles"),
                 (100, None, "100 or more cycles"))
BIST_CONFIG = ("BIST_CTRL", "BIST_PRBS_SEED", "BIST_MARKER", "BIST_GNG_SEED", "BIST_LB_K", "BIST_LB_KSIGMA")
REFUSED_WHEN = ("outside soft reset", "with only ENC_SRST", "with only DEC_SRST")
EVENTS = {
    "lost decoder descriptor (DEC_LOST)": pm.CNT_DEC_LOST,
    "short decoder frame (DEC_SHORT)": pm.CNT_DEC_SHORT,
    "long decoder frame (DEC_LONG)": pm.CNT_DEC_LONG,
    "short encoder frame (ENC_SHORT)": pm.CNT_ENC_SHORT,
    "long encoder frame (ENC_LONG)": pm.CNT_ENC_LONG,
    "LLR beats with no descriptor (NO_DESC)": pm.CNT_NO_DESC,
    "LLR buffer overrun (OVERRUN)": pm.CNT_OVERRUN,
    "gap inside a chain (UNDERRUN)": pm.CNT_UNDERRUN,
    "output FIFO full, frame closed (OFIFO_OVF)": pm.CNT_OFIFO_OVF,
    "refused descriptor push (DESC_REFUSED)": pm.CNT_DESC_REFUSED,
}


def cover_point_names():
    names = [f"encoder frame at rate {r}" for r in RATES] + [f"decoder frame at rate {r}" for r in RATES]
    names += ["terminated frame", "continuous frame", "frame of length 1", "frame shorter than M",
              f"frame at the descriptor limit ({LENGTH_LIMIT} steps)",
              "puncture period that does not divide the frame length",
              "code switch between frames", "code switch whose first step carries a marker"]
    names += list(EVENTS)
    names += ["descriptor refused with the queue full"]
    names += [f"{register} write refused {when}" for when in REFUSED_WHEN for register in BIST_CONFIG]
    names += ["encoder soft reset in mid-frame", "decoder soft reset in mid-frame", "hard reset under traffic"]
    names += [f"sink stall of {label}" for _, _, label in STALL_CLASSES]
    names += ["modem backpressure on coded out"]
    return names


def checker_class(case):
    named = case / "checker"
    if not named.exists():
        return ct.Checker
    path = ROOT / named.read_text().strip()
    spec = importlib.util.spec_from_file_location(path.stem, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return next(value for value in vars(module).values()
                if isinstance(value, type) and issubclass(value, ct.Checker) and value is not ct.Checker)


def runs_of(trace, kind):
    """Lengths of the runs of consecutive cycles with a trace line of this kind."""
    cycles = sorted({cycle for cycle, _, _, name, _ in trace if name == kind})
    lengths, start = [], None
    for index, cycle in enumerate(cycles):
        if start is None:
            start = cycle
        if index + 1 == len(cycles) or cycles[index + 1] != cycle + 1:
            lengths.append(cycle - start + 1)
            start = None
    return lengths


def replay(case, trace, cfg):
    """Hits of every cover point in one run, as a Counter."""
    checker = checker_class(case)(str(case), str(trace), cfg)
    hits = Counter()
    enc, dec, regs = checker.enc, checker.dec, checker.regs
    enc_frames = []   # records in the order their first step was made
    first_marker = {}
    started = set()

    emit = enc._emit

    def emit_logged(frame, u, marker, info_cycle, tail=False):
        record = frame["record"]
        if frame["steps"] == 0:
            enc_frames.append(record)
            started.add(id(record))
            first_marker[id(record)] = marker
        return emit(frame, u, marker, info_cycle, tail)
    enc._emit = emit_logged

    def encoder_busy():
        return any(r.done_cycle is None and id(r) in started for r in enc.records)

    def decoder_busy(cycle):
        return any(f.epoch == len(dec.cuts) and f.steps and (f.record.done_cycle is None
                                                             or f.record.done_cycle > cycle) for f in dec.frames)

    enc_soft = enc.soft_reset

    def enc_soft_logged(cycle):
        if encoder_busy():
            hits["encoder soft reset in mid-frame"] += 1
        return enc_soft(cycle)
    enc.soft_reset = enc_soft_logged

    dec_soft = dec.soft_reset

    def dec_soft_logged(cycle):
        if decoder_busy(cycle):
            hits["decoder soft reset in mid-frame"] += 1
        return dec_soft(cycle)
    dec.soft_reset = dec_soft_logged

    on_rst = checker.on_rst

    def on_rst_logged(cycle, level):
        if level == 0 and (encoder_busy() or decoder_busy(cycle)):
            hits["hard reset under traffic"] += 1
        return on_rst(cycle, level)
    checker.on_rst = on_rst_logged

    push = regs.push

    def push_logged(cycle, path_index, data):
        path = regs.paths[path_index]
        depth = cfg.dec_desc_depth if path_index else cfg.enc_desc_depth
        full = path.maybe_full(cycle, depth) is True
        response = push(cycle, path_index, data)
        if full and response == pm.SLVERR:
            hits["descriptor refused with the queue full"] += 1
        return response
    regs.push = push_logged

    checker.run()

    # frames
    frames = [("encoder", r) for r in enc_frames] + [("decoder", r) for r in dec.records_seen if r.steps]
    for path, record in frames:
        desc = record.desc
        hits[f"{path} frame at rate {RATES[desc.rate]}"] += 1
        hits["terminated frame" if desc.term else "continuous frame"] += 1
        if desc.length == 1:
            hits["frame of length 1"] += 1
        if desc.code is not None and desc.length < desc.code.m:
            hits["frame shorter than M"] += 1
        if desc.length == LENGTH_LIMIT:
            hits[f"frame at the descriptor limit ({LENGTH_LIMIT} steps)"] += 1
        if desc.length % pm.RATE_PERIOD[desc.rate]:
            hits["puncture period that does not divide the frame length"] += 1
    for before, after in zip(enc_frames, enc_frames[1:]):
        if after.desc.slot != before.desc.slot:
            hits["code switch between frames"] += 1
            if first_marker.get(id(after)):
                hits["code switch whose first step carries a marker"] += 1

    # events the model found
    totals = defaultdict(int)
    for _, counters, _ in regs.epochs:
        for index, log in enumerate(counters):
            totals[index] += sum(event[1] for event in log.events)
    for name, index in EVENTS.items():
        if totals[index]:
            hits[name] += totals[index]

    # stalls
    for length in runs_of(checker.trace, "DSTALL"):
        for low, high, label in STALL_CLASSES:
            if length >= low and (high is None or length <= high):
                hits[f"sink stall of {label}"] += 1
    if any(name == "CSTALL" for _, _, _, name, _ in checker.trace):
        hits["modem backpressure on coded out"] += 1
    return hits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default="build/coverage")
    args = parser.parse_args()
    work = ROOT / args.work
    listing = work / "runs_top.tsv"
    if not listing.exists():
        print(f"cover points: FAIL, no top-level runs in {listing.relative_to(ROOT)}")
        return 1

    names = cover_point_names()
    totals, where, failed, replayed = Counter(), defaultdict(list), [], []
    for line in listing.read_text().splitlines():
        name, verdict, data, _ = line.split("\t")
        name = name.split(":", 1)[1]
        if verdict != "PASS":
            continue
        run = Path(data).parent
        if name.startswith("sv_"):
            # an SV test prints COVER and the point's name once it has checked the case
            for text in (run / "run.log").read_text().splitlines():
                if text.startswith("COVER "):
                    point = text.removeprefix("COVER ").strip()
                    if point not in names:
                        failed.append(f"{name}: unknown cover point {point!r}")
                        continue
                    totals[point] += 1
                    where[point].append(name)
            continue
        case = ROOT / "dv/tests/cases" / name
        cfg = pm.Config.parse(run.parent.name.removeprefix("cfg_").replace("_", ","))
        try:
            hits = replay(case, run / "trace.txt", cfg)
        except Exception as error:  # a replay that fails gives no hits
            failed.append(f"{name}: {type(error).__name__} {error}"[:200])
            continue
        replayed.append(name)
        for point, count in hits.items():
            totals[point] += count
            where[point].append(name)
    rows = [f"{'cover point':58} {'count':>8}  result  first runs"]
    for point in names:
        count = totals[point]
        rows.append(f"{point:58} {count:8}  {'hit' if count else 'NOT HIT':7} {' '.join(where[point][:3])}")
    missed = [p for p in names if not totals[p]]
    rows.append("")
    rows.append(f"scenario runs replayed: {len(replayed)}, failures: {len(failed)}, "
                f"cover points hit: {len(names) - len(missed)} of {len(names)}")
    rows += [f"failed: {line}" for line in failed]
    text = "\n".join(rows) + "\n"
    (work / "cover_points.txt").write_text(text)
    print(text, end="")
    ok = not missed and not failed
    print(f"cover points: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
