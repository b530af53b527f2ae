#!/usr/bin/env python3
"""Scenario trace of the synthesized netlist, checked by the model as check_trace.py does."""
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import check_trace as ct  # noqa: E402
import pfc_model as pm  # noqa: E402


# NO ENCODER PROBE
# Synthesis removes the tail, term and fresh flags of the encoder output,
# which nothing after the encoder reads, and the step handshake is not a net
# of the netlist. The trace has no CSTEP lines, so the model's probe steps are
# dropped. The coded stream is still checked bit for bit at the port.
class StepsAtProbe(list):
    def append(self, step):
        # The newest step stays, because the model marks it last at a frame end.
        self[:] = [step]

    def __bool__(self):
        return False


class GateEncoderPath(pm.EncoderPath):
    @property
    def steps(self):
        return self._steps

    @steps.setter
    def steps(self, value):
        self._steps = StepsAtProbe(value)


class GateChecker(ct.Checker):
    def __init__(self, folder, trace, cfg):
        super().__init__(folder, trace, cfg)
        self.enc.__class__ = GateEncoderPath
        self.enc.steps = []

    def handler_table(self, handlers):
        handlers = dict(handlers)
        handlers["CSTEP"] = lambda cycle, fields: self.fail(cycle, "encoder probe line", "none", "CSTEP")
        return handlers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("trace")
    parser.add_argument("--cfg", required=True, help="lanes,num_proc,m_max,t_max")
    args = parser.parse_args()
    checker = GateChecker(args.scenario, args.trace, pm.Config.parse(args.cfg))
    try:
        checker.run()
    except ct.Mismatch as error:
        print(f"FAIL {error}")
        return 1

    # Every stimulus beat must be in the trace. A looped-back scenario must also show coded and decoded beats,
    # while one that drives its LLR beats from a file (the NO_DESC and soft-reset cases) may decode nothing.
    beats = len(ct.read_stream(os.path.join(args.scenario, "info.txt")))
    taken = sum(1 for line in checker.trace if line[3] == "INFO")
    llr_beats = len(ct.read_stream(os.path.join(args.scenario, "llr.txt")))
    driven = sum(1 for line in checker.trace if line[3] == "LLR")
    if llr_beats:
        missing = taken != beats or driven != llr_beats
    else:
        missing = taken != beats or not beats or not checker.coded_beats or not checker.dec_beats
    if missing:
        print(f"FAIL {checker.name}: {taken} of {beats} information beats, {driven} of {llr_beats} LLR beats, "
              f"{checker.coded_beats} coded and {checker.dec_beats} decoded beats in the trace")
        return 1
    print(f"PASS {checker.name}: {checker.coded_beats} coded beats, {checker.latency_checked} encoder latencies, "
          f"{driven} LLR beats, {checker.dec_beats} decoded beats, {checker.latency_checked_dec} decoder latencies, "
          f"{checker.port_delays_checked} port delays, {checker.syndrome_checked} coded rate-1/2 chains "
          "with zero syndrome")
    return 0


if __name__ == "__main__":
    sys.exit(main())
