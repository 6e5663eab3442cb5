# ---------------------------------------------------------------------------
# gen.py  PRBS checker scenarios through sync and checker
# ---------------------------------------------------------------------------
"""Writes the bench files for tb_checker_prbs into the folder given."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import chk_model as cm  # noqa: E402
import stimgen as sg  # noqa: E402

SEED = 7


def main(outdir):
    bench = sg.Bench(SEED)
    rng = bench.rng
    checks = []

    # first bits of each pattern and the lock bound on clean data
    for p, (n, m, inv) in cm.PRBS.items():
        first = cm.prbs_data(p, 2 * n)
        expect = [1 ^ inv] * n
        assert first[:n] == expect, (p, first[:n])
        for a in range(n, 2 * n):
            assert (first[a] ^ inv) == ((first[a - n] ^ inv) ^ (first[a - m] ^ inv))
        for verify in (8, 64, rng.randint(9, 200)):
            ctx = cm.Context(pattern=p, verify_len=verify, cmd_first=1, sync_start=8,
                             sync_length=200, lock_fail_bits=0)
            data = cm.prbs_data(p, 600 + rng.randint(0, 7))
            bench.add(sg.sector(ctx, data, pre=40 + rng.randint(0, 7)), ctx)
            checks.append(("bound", p, verify, len(bench.gates) - 1))

    # constant streams never lock, for every pattern
    for p in cm.PRBS:
        for value in (0, 1):
            ctx = cm.Context(pattern=p, verify_len=8, cmd_first=1, lock_fail_bits=0)
            bench.add(sg.sector(ctx, [value] * 400), ctx)
            checks.append(("never", p, value, len(bench.gates) - 1))

    # erased regions and error bursts keep the bit count
    for p, (n, m, inv) in cm.PRBS.items():
        for mode in ("zero", "one", "random", "invert"):
            ctx = cm.Context(pattern=p, verify_len=2 * n + 8, slip_window=64,
                             slip_threshold=4, cmd_first=1, lock_fail_bits=0)
            data = cm.prbs_data(p, 1800)
            data = sg.flip_burst(data, 1200 + rng.randint(0, 40), rng.randint(20, 120), rng, mode)
            bench.add(sg.sector(ctx, data), ctx)
            checks.append(("relock0", p, mode, len(bench.gates) - 1))

    # slips of -8 to +8 bits, and beyond
    for p, (n, m, inv) in cm.PRBS.items():
        for s in list(range(-8, 0)) + list(range(1, 9)) + [rng.choice((-12, -9, 9, 15))]:
            # sparse early PRBS23 and PRBS31 bits can fake a lock on a short run
            ctx = cm.Context(pattern=p, verify_len=rng.choice((n + 16, 2 * n + 8)),
                             slip_window=32, slip_threshold=2, cmd_first=1, lock_fail_bits=0)
            data = cm.prbs_data(p, 1600 + 300 * (n > 20))
            at = 1000 + 300 * (n > 20) + rng.randint(0, 20)
            if s > 0:
                data = sg.insert_bits(data, at, s, rng)
            else:
                data = sg.delete_bits(data, at, -s)
            bench.add(sg.sector(ctx, data), ctx)
            checks.append(("slip", p, s, len(bench.gates) - 1))

    # lock failure within a gate and across the gates of one command
    ctx = cm.Context(pattern=3, verify_len=40, lock_fail_bits=150, cmd_first=1)
    bench.add(sg.sector(ctx, [rng.randint(0, 1) for _ in range(450)]), ctx)
    for k in range(3):
        ctx = cm.Context(pattern=3, verify_len=40, lock_fail_bits=150, cmd_first=0)
        bench.add(sg.sector(ctx, [rng.randint(0, 1) for _ in range(rng.randint(60, 130))]), ctx)
    ctx = cm.Context(pattern=3, verify_len=40, lock_fail_bits=150, cmd_first=0)
    bench.add(sg.sector(ctx, cm.prbs_data(3, 300)), ctx)

    # a lock failure one bit before the bit that declares the lock, on it, and after it
    for k in range(12):
        p = rng.choice(list(cm.PRBS))
        data = [rng.randint(0, 1) for _ in range(rng.randint(16, 80))] + cm.prbs_data(p, 240)
        probe = cm.Context(pattern=p, verify_len=24, lock_fail_bits=0, cmd_first=1)
        at = cm.check_gate(data, probe, cm.CheckerState())["declare"].index(1)
        ctx = cm.Context(pattern=p, verify_len=24, lock_fail_bits=at + k % 3, cmd_first=1)
        bench.add(sg.sector(ctx, data), ctx)
        checks.append(("fail_at_lock", p, (at, k % 3), len(bench.gates) - 1))

    # two gates in flight with different patterns, commands of a few gates
    fail_bits = 0
    for k in range(12):
        p = rng.choice(list(cm.PRBS))
        cmd_first = int(k == 0 or rng.random() < 0.3)
        if cmd_first:
            fail_bits = rng.randint(0, 300)
        ctx = cm.Context(pattern=p, verify_len=rng.randint(8, 40), cmd_first=cmd_first,
                         slip_window=rng.randint(8, 80), slip_threshold=rng.randint(0, 6),
                         lock_fail_bits=fail_bits)
        data = cm.prbs_data(p, rng.randint(40, 200))
        if rng.random() < 0.5:
            data = sg.flip_burst(data, rng.randint(0, len(data)), rng.randint(1, 30), rng)
        bench.add(sg.sector(ctx, data, pre=rng.randint(0, 9)), ctx, idle=0)

    # small windows, small thresholds and random errors
    for k in range(30):
        p = rng.choice(list(cm.PRBS))
        ctx = cm.Context(pattern=p, verify_len=rng.randint(0, 30), cmd_first=1,
                         slip_window=rng.randint(0, 40), slip_threshold=rng.randint(0, 3),
                         lock_fail_bits=rng.randint(8, 200))
        data = cm.prbs_data(p, rng.randint(100, 500))
        for _ in range(rng.randint(0, 12)):
            data[rng.randrange(len(data))] ^= 1
        if rng.random() < 0.3:
            s = rng.randint(-10, 10)
            at = rng.randrange(len(data))
            data = sg.insert_bits(data, at, s, rng) if s > 0 else sg.delete_bits(data, at, -s)
        reset_at = None
        if k == 20:
            reset_at = 12
        bench.add(sg.sector(ctx, data, pre=rng.randint(0, 20)), ctx, reset_at=reset_at)
        if reset_at is not None:
            ctx = cm.Context(pattern=0, verify_len=20, cmd_first=1, lock_fail_bits=0)
            bench.add(sg.sector(ctx, cm.prbs_data(0, 200)), ctx, idle=0)

    # gates that no command owns still lock and flag errors on the pattern
    # the context names
    for k in range(8):
        p = rng.choice(list(cm.PRBS))
        ctx = cm.Context(pattern=p, measure=0, average=0, cmd_first=0,
                         verify_len=rng.randint(8, 40), slip_window=rng.randint(16, 80),
                         slip_threshold=rng.randint(2, 6), lock_fail_bits=0)
        data = cm.prbs_data(p, rng.randint(300, 500))
        for _ in range(rng.randint(2, 5)):
            data[rng.randrange(150, len(data))] ^= 1
        bench.add(sg.sector(ctx, data, pre=rng.randint(0, 20)), ctx)
        checks.append(("unowned", p, None, len(bench.gates) - 1))

    bench.build(outdir)

    # the model agrees with the statements of the specification
    for kind, p, arg, gi in checks:
        g = bench.gates[gi]
        n = cm.PRBS[p][0]
        recs = g["records"]
        pos0 = g["pos0"]
        assert pos0 is not None, (kind, p, arg)
        checked = []
        for r in recs:
            for j in range(r["count"]):
                if (r["checked"] >> j) & 1:
                    checked.append(r["position"] + j if r["position"] < 2 ** 31 else None)
        if kind == "bound":
            first_checked = min(k for k in checked if k is not None)
            assert first_checked == n + max(arg, 8), (p, arg, first_checked)
        elif kind == "never":
            assert not any(r["locked"] for r in recs), (p, arg)
        elif kind == "relock0":
            slips = [r for r in recs if r["slip"]]
            assert sum(r["lock_loss"] for r in recs) >= 1, (p, arg)
            assert slips and all(r["slip_size"] == 0 and not r["slip_unresolved"] for r in slips)
        elif kind == "fail_at_lock":
            at, extra = arg
            fails = []
            seen = 0
            for r in recs:
                if r["lock_fail"]:
                    below = r["data"] & ((1 << r["lock_fail_lane"]) - 1)
                    assert (r["data"] >> r["lock_fail_lane"]) & 1, r
                    fails.append(seen + bin(below).count("1"))
                seen += bin(r["data"]).count("1")
            # the bit that declares the lock is the last one without lock
            expect = [at - 1 + extra] if extra < 2 else []
            assert fails == expect, (p, at, extra, fails)
        elif kind == "unowned":
            assert any(r["locked"] for r in recs), (p, gi)
            assert any(r["checked"] for r in recs), (p, gi)
            assert any(r["error"] for r in recs), (p, gi)
        elif kind == "slip":
            slips = [r for r in recs if r["slip"]]
            assert slips, (p, arg)
            if abs(arg) <= 8:
                assert slips[0]["slip_size"] & 31 == arg & 31, (p, arg, slips[0])
                assert not slips[0]["slip_unresolved"]
            else:
                assert slips[0]["slip_unresolved"], (p, arg)
    print("gen: %d gates written to %s" % (len(bench.gates), outdir))


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "build/chk/checker_prbs")
