import time

import numpy as np
from py3gpp import nrCRCEncode, nrDLSCHInfo
from py3gpp.nrDLSCHInfo import getZarray, getZlist
from py3gpp.nrLDPCEncode import _check_cw, _load_basegraph

import chain
from chain import sfec_model as model

passed = 0
failed = 0


def check(condition, what):
    global passed, failed
    if condition:
        passed += 1
    else:
        failed += 1
        print(f"FAIL: {what}")


# TABLES
def test_tables():
    sizes = sorted(z for z in range(1, 385) if model.lifting_set(z) >= 0)
    check(sizes == [int(z) for z in getZlist()], "lifting sizes equal py3gpp's list")
    for index, group in enumerate(getZarray()):
        check(all(model.lifting_set(z) == index for z in group), f"lifting set {index}")
    for bg, rows, columns in ((0, 46, 68), (1, 42, 52)):
        for z_set in range(8):
            graph = _load_basegraph(z_set, bg + 1)
            ours = np.array([[model.shift(bg, z_set, m, c) for c in range(columns)] for m in range(rows)])
            check(np.array_equal(ours, graph.astype(int)), f"BG{bg + 1} set {z_set} shift table")


# CRC
def test_crc(rng):
    for name in ("6", "11", "16", "24A", "24B", "24C"):
        for length in (1, 7, 8, 9, 40, 333, 1000):
            bits = rng.integers(0, 2, length)
            encoded = nrCRCEncode(bits, name)[:, 0]
            parity = int("".join(str(int(b)) for b in encoded[length:]), 2)
            check(model.crc(bits, name) == parity, f"CRC{name} of {length} bits")
            check(model.crc(encoded, name) == 0, f"CRC{name} remainder of a codeword")


# PLANNER
def test_planner(rng):
    compared = 0
    for trial in range(600):
        a = 8 * int(np.exp(rng.uniform(np.log(3), np.log(159749))))
        rate = float(rng.uniform(0.1, 0.95))
        info = nrDLSCHInfo(a, rate)
        if trial % 2 and info["C"] > 1:
            # Round B down to a multiple of 8C, the segment alignment the descriptor check asks for
            b = int((a + info["L"]) // (8 * info["C"]) * (8 * info["C"]))
            if b - info["L"] >= 24 and nrDLSCHInfo(b - info["L"], rate)["C"] == info["C"]:
                a = b - info["L"]
                info = nrDLSCHInfo(a, rate)
        bg = info["BGN"] - 1
        check(model.choose_base_graph(a, rate) == bg, f"base graph choice A={a} R={rate:.3f}")
        qm = int(rng.choice([1, 2, 4, 6, 8]))
        layers = int(rng.integers(1, 5))
        unit = qm * layers
        g = unit * max(info["C"], int((a + info["L"]) / rate / unit))
        desc = model.decode_descriptor(a, bg, qm, layers, int(rng.integers(0, 4)), g)
        p = model.plan(desc)
        b = a + info["L"]
        aligned = info["C"] == 1 or b % (8 * info["C"]) == 0
        check(bool(p["valid"]) == (aligned and info["C"] <= 152), f"plan validity A={a} BG{bg + 1}")
        if not p["valid"]:
            continue
        compared += 1
        ok = (p["c"] == info["C"] and p["z"] == info["Zc"] and p["k"] == info["K"] and p["f"] == info["F"]
              and p["k_prime"] == info["K"] - info["F"] and p["l"] == info["L"])
        check(ok, f"segmentation A={a} BG{bg + 1}: {p} vs {info}")
        lengths = chain.block_lengths(g, p["c"], layers, qm)
        check([blk["e"] for blk in p["blocks"]] == lengths, f"E_r A={a}")
        check(sum(lengths) == g, f"E_r sum A={a}")
    check(compared > 250, "planner sweep compared enough valid cases")


def expected_reach(p, block):
    """Walk the circular buffer position by position"""
    fs, fe = p["k_prime"] - 2 * p["z"], p["k"] - 2 * p["z"]
    position, taken = block["k0"], 0
    while taken < block["e"]:
        if position >= p["ncb"]:
            return p["ncb"]
        if not fs <= position < fe:
            taken += 1
        position += 1
    return position


def test_descriptor_checks():
    base = dict(tbs=1000, bg=0, qm=2, layers=1, rv=0, g=3000, max_iter=8)

    def status(**changes):
        fields = dict(base, **changes)
        return model.plan(model.decode_descriptor(**fields))["valid"]

    check(status(), "reference descriptor is valid")
    for name, changes in [
        ("tbs below 24", dict(tbs=16)), ("tbs not multiple of 8", dict(tbs=1004)),
        ("tbs above 1277992", dict(tbs=1278000)), ("qm 3", dict(qm=3)), ("qm 0", dict(qm=0)),
        ("qm 10", dict(qm=10)), ("layers 0", dict(layers=0)), ("layers 5", dict(layers=5)),
        ("max_iter 0", dict(max_iter=0)), ("max_iter 21", dict(max_iter=21)),
        ("C above 152", dict(tbs=600000, bg=1, g=1200000)),
        ("B not multiple of 8C", dict(tbs=10000, g=30000)),
        ("coded_bits 0", dict(g=0)), ("coded_bits 2^24", dict(g=1 << 24)),
        ("coded_bits not multiple of NL.Qm", dict(g=3001)), ("coded_bits not multiple of NL.Qm (layers)",
                                                               dict(layers=4, g=3004)),
        ("a block with E 0", dict(tbs=16848, g=4)),
        ("Nref below K-2Z+1", dict(lbrm=True, tbs_lbrm=100)),
        ("harq_span above Ncb", dict(harq_combine=True, harq_span=4000)),
        ("harq_addr unaligned with combine", dict(harq_combine=True, harq_addr=0x1020)),
        ("harq_addr unaligned with write-back", dict(harq_writeback=True, harq_addr=0x1001)),
    ]:
        check(not status(**changes), f"INVALID_PARAM: {name}")

    # Boundaries that are legal
    p = model.plan(model.decode_descriptor(**base))
    n_min = p["k"] - 2 * p["z"] + 1
    tbs_lbrm = -(-2 * n_min // 3)
    check(status(lbrm=True, tbs_lbrm=tbs_lbrm), "Nref = K-2Z+1 is legal")
    check(not status(lbrm=True, tbs_lbrm=tbs_lbrm - 1), "Nref = K-2Z is not legal")
    check(status(harq_combine=True, harq_span=p["ncb"]), "harq_span = Ncb is legal")
    check(status(tbs=1277992, g=2000000, qm=8), "largest TBS is legal")
    check(status(harq_addr=0x1001), "harq_addr unchecked without HARQ flags")
    check(status(tbs=24, max_iter=20, g=(1 << 24) - 16, qm=4, layers=4), "coded_bits 2^24-16 legal")


def test_build_lanes():
    """Z above the build's Lanes fails a decode job and nothing else"""
    def plan(tbs, bg, lanes):
        return model.plan(model.decode_descriptor(tbs, bg, 2, 1, 0, 3 * tbs), model.BuildSizes(lanes, 64, 10))

    for tbs, bg, z in ((504, 1, 72), (8000, 0, 384), (256, 0, 13), (1000, 1, 104)):
        check(plan(tbs, bg, 384)["z"] == z, f"TBS {tbs} BG{bg + 1} takes Z = {z}")
        for lanes in range(32, 385, 32):
            p = plan(tbs, bg, lanes)
            if z > lanes:
                check(not p["valid"] and p["reason"] == "lanes", f"Z = {z} fails at {lanes} lanes ({p['reason']})")
            else:
                check(p["valid"], f"Z = {z} is valid at {lanes} lanes")

    for sizes in ((0, 64, 10), (48, 64, 10), (416, 64, 10), (400, 64, 10)):
        try:
            model.Model(model.BuildSizes(*sizes))
            check(False, f"build sizes {sizes} accepted")
        except RuntimeError:
            pass

    # The job touches nothing, and encode jobs of the same Z are unchanged
    sim = model.Model(model.BuildSizes(32, 16, 8))
    sim.write(0x1000, bytes([20]) * 1512)
    desc = model.decode_descriptor(504, 1, 2, 1, 0, 1512, llr_addr=0x1000, out_addr=0x9000, cookie=0x72)
    result = sim.run_job(desc, index=9)
    check(result["status"] == 2 and result["words"][0] == 0x20072 and result["words"][1] == 9 and
          not any(result["words"][2:]) and not result["writes"] and not result["blocks"],
          "decode job with Z = 72 at 32 lanes: INVALID_PARAM touching nothing")
    sim.write(0x5000, bytes(63))
    result = sim.run_job(model.encode_descriptor(504, 1, 2, 1, 0, 1512, in_addr=0x5000, out_addr=0xA000), ring=1)
    check(result["status"] == 0 and result["writes"], "encode job with Z = 72 at 32 lanes")


def test_plan_fields(rng):
    for _ in range(300):
        bg = int(rng.integers(0, 2))
        a = 8 * int(rng.integers(3, 4000))
        qm = int(rng.choice([1, 2, 4, 6, 8]))
        layers = int(rng.integers(1, 5))
        lbrm = bool(rng.integers(0, 2))
        rv = int(rng.integers(0, 4))
        g = qm * layers * int(rng.integers(1, 6000))
        combine = bool(rng.integers(0, 2))
        p0 = model.plan(model.decode_descriptor(a, bg, qm, layers, rv, g))
        if not p0["valid"]:
            continue
        tbs_lbrm = int(rng.integers(p0["k"], 3 * p0["n"])) if lbrm else 0
        span = int(rng.integers(0, p0["n"] + 1)) if combine else 0
        desc = model.decode_descriptor(a, bg, qm, layers, rv, g, lbrm=lbrm, tbs_lbrm=tbs_lbrm,
                                       harq_combine=combine, harq_span=span, harq_addr=0x40000,
                                       llr_addr=0x1003)
        p = model.plan(desc)
        if not p["valid"]:
            ncb = chain.circular_buffer(bg, p0["z"], p0["c"], lbrm, tbs_lbrm)
            check((lbrm and 3 * tbs_lbrm // (2 * p0["c"]) < p0["k"] - 2 * p0["z"] + 1) or span > ncb,
                  f"plan rejected only for Nref or span: {p['reason']}")
            continue
        ncb = chain.circular_buffer(bg, p["z"], p["c"], lbrm, tbs_lbrm)
        check(p["ncb"] == ncb, f"Ncb A={a} lbrm={lbrm}")
        k0 = chain.start_position(bg, rv, ncb, p["z"])
        reaches = []
        offset = 0x1003
        for blk in p["blocks"]:
            check(blk["k0"] == k0, "k0")
            reach = expected_reach(p, blk)
            reaches.append(reach)
            check(blk["reach"] == reach, f"reach A={a} r={blk['index']}")
            check(blk["llr_addr"] == offset, "block LLR address")
            offset += blk["e"]
        span_new = max(reaches + ([span] if combine else []))
        check(p["new_span"] == span_new, "new span")
        rows = min(max(-(-(span_new + 2 * p["z"]) // p["z"]) - p["kb_graph"], 4), 42 if bg else 46)
        check(p["rows"] == rows, "rows")
        stride = -(-ncb * 6 // 512)
        check(p["stride_beats"] == stride, "stride")
        check(all(blk["harq_addr"] == 0x40000 + 64 * blk["index"] * stride for blk in p["blocks"]),
              "block HARQ address")
        check(p["harq_region_end"] == 0x40000 + 64 * p["c"] * stride, "HARQ region end")


# RATE RECOVERY
def spec_accumulate(p, block, llrs, qm):
    """Repetition order of the specification, one addition at a time"""
    fs, fe = p["k_prime"] - 2 * p["z"], p["k"] - 2 * p["z"]
    positions, position = [], block["k0"]
    while len(positions) < block["e"]:
        if not fs <= position < fe:
            positions.append(position)
        position = (position + 1) % p["ncb"]
    sums = [0] * p["ncb"]
    symbols = block["e"] // qm
    for group in range(0, symbols, 32):
        for i in range(qm):
            for j in range(group, min(group + 32, symbols)):
                where = positions[i * symbols + j]
                llr = max(-31, min(31, int(llrs[j * qm + i])))
                sums[where] = max(-31, min(31, sums[where] + llr))
    return np.array(sums, np.int8)


def test_repetition_order(rng):
    cases = 0
    for _ in range(40):
        bg = int(rng.integers(0, 2))
        a = 8 * int(rng.integers(3, 40))
        qm = int(rng.choice([1, 2, 4, 6, 8]))
        layers = int(rng.integers(1, 3))
        rv = int(rng.integers(0, 4))
        p = model.plan(model.decode_descriptor(a, bg, qm, layers, rv, qm * layers))
        g = qm * layers * int(rng.integers(1, 4 * p["ncb"] // (qm * layers)))
        desc = model.decode_descriptor(a, bg, qm, layers, rv, g)
        p = model.plan(desc)
        if not p["valid"]:
            continue
        llrs = rng.integers(-128, 128, p["blocks"][0]["e"]).astype(np.int8)
        ours = model.accumulate_block(desc, 0, llrs)
        check(np.array_equal(ours, spec_accumulate(p, p["blocks"][0], llrs, qm)),
              f"repetition order A={a} BG{bg + 1} Qm={qm} E={g}")
        cases += 1
    check(cases > 30, "repetition-order cases ran")


def pack_harq(values):
    bits = ((np.asarray(values, np.int64)[:, None] & 0x3F) >> np.arange(6)) & 1
    stream = bits.reshape(-1)
    beats = -(-stream.size // 512)
    stream = np.concatenate([stream, np.zeros(beats * 512 - stream.size, np.int64)])
    return np.packbits(stream.reshape(-1, 8)[:, ::-1], axis=1).reshape(-1)


# ENCODING CHAIN
CHAIN_CASES = [
    dict(name="BG1 Z=2", a=24, bg=0, qm=2, layers=1, rv=0, g=400),
    dict(name="BG1 C=3 Qm=4", a=16848, bg=0, qm=4, layers=1, rv=0, g=34000),
    dict(name="BG1 Qm=1", a=1000, bg=0, qm=1, layers=1, rv=0, g=2300),
    dict(name="BG1 Qm=6", a=4000, bg=0, qm=6, layers=1, rv=0, g=9000),
    dict(name="BG1 Qm=8 NL=4", a=12008, bg=0, qm=8, layers=4, rv=0, g=22528),
    dict(name="BG1 RV1", a=2000, bg=0, qm=2, layers=1, rv=1, g=7000),
    dict(name="BG1 RV2", a=2000, bg=0, qm=4, layers=1, rv=2, g=7000),
    dict(name="BG1 RV3", a=2000, bg=0, qm=6, layers=1, rv=3, g=7002),
    dict(name="BG1 rate 0.9", a=8000, bg=0, qm=4, layers=1, rv=0, g=8920),
    dict(name="BG1 unequal E, NL=2", a=15880, bg=0, qm=4, layers=2, rv=0, g=19208),
    dict(name="BG1 LBRM RV3 E above Ncb", a=1600, bg=0, qm=2, layers=1, rv=3, g=4000, lbrm=True, tbs_lbrm=1700),
    dict(name="BG1 LBRM C=2 RV2", a=10008, bg=0, qm=4, layers=2, rv=2, g=24000, lbrm=True, tbs_lbrm=14000),
    dict(name="BG2 Kb=6", a=120, bg=1, qm=2, layers=1, rv=0, g=600),
    dict(name="BG2 Kb=6 E above 3 Ncb", a=40, bg=1, qm=2, layers=1, rv=0, g=2000),
    dict(name="BG2 Kb=8", a=400, bg=1, qm=4, layers=1, rv=0, g=1600),
    dict(name="BG2 Kb=9", a=600, bg=1, qm=2, layers=1, rv=3, g=2400),
    dict(name="BG2 A=24 RV1", a=24, bg=1, qm=1, layers=1, rv=1, g=300),
    dict(name="BG2 C=3 Qm=8", a=7992, bg=1, qm=8, layers=1, rv=0, g=40000),
    dict(name="BG2 LBRM NL=3 RV3", a=3000, bg=1, qm=6, layers=3, rv=3, g=12600, lbrm=True, tbs_lbrm=4000),
]


def run_chain_case(case, rng, index):
    name = case["name"]
    a, bg, qm, layers, rv, g = case["a"], case["bg"], case["qm"], case["layers"], case["rv"], case["g"]
    lbrm, tbs_lbrm = case.get("lbrm", False), case.get("tbs_lbrm", 0)
    tb = rng.integers(0, 2, a)
    bits, cbs, coded = chain.transmit(tb, bg, qm, layers, rv, g, lbrm, tbs_lbrm)
    check(bits.size == g, f"{name}: py3gpp produced G bits")

    # Segmentation against py3gpp
    base = dict(tbs=a, bg=bg, qm=qm, layers=layers, rv=rv, g=g, lbrm=lbrm, tbs_lbrm=tbs_lbrm, max_iter=8)
    p = model.plan(model.decode_descriptor(**base))
    check(p["valid"] == 1, f"{name}: plan valid ({p['reason']})")
    if not p["valid"]:
        return
    check(p["c"] == cbs.shape[1] and p["k"] == cbs.shape[0], f"{name}: C and K against py3gpp")
    check(p["k_prime"] == int(np.sum(cbs[:, 0] != -1)), f"{name}: K' against py3gpp fillers")
    check(coded.shape[0] == p["n"], f"{name}: N against py3gpp")
    word = np.concatenate([np.where(cbs[:2 * p["z"], 0] == -1, 0, cbs[:2 * p["z"], 0]),
                           np.where(coded[:, 0] == -1, 0, coded[:, 0])])
    check(_check_cw(_load_basegraph(p["z_set"], bg + 1), p["z"], word),
          f"{name}: py3gpp codeword satisfies the parity checks of the model's lifting set")
    print(f"  {name}: C={p['c']} Z={p['z']} K'={p['k_prime']} Ncb={p['ncb']} rows={p['rows']} "
          f"span={p['new_span']} E={[blk['e'] for blk in p['blocks'][:2]]}")

    # Noiseless rate recovery against py3gpp
    magnitudes = rng.integers(1, 40, g)
    clean = (magnitudes * (1 - 2 * bits)).astype(np.int8)
    expected = chain.rate_recover(clean.astype(float), a, bg, qm, layers, rv, lbrm, tbs_lbrm)
    desc = model.decode_descriptor(**base, harq_writeback=True, harq_addr=0x100000)
    for r in range(p["c"]):
        blk = p["blocks"][r]
        ours = model.rate_recover_block(desc, r, clean[blk["llr_addr"]:blk["llr_addr"] + blk["e"]])
        theirs = expected[r]
        reference = np.where(np.isinf(theirs), 31, np.clip(theirs, -31, 31)).astype(np.int64)
        check(np.array_equal(ours[2 * p["z"]:2 * p["z"] + p["n"]].astype(np.int64), reference),
              f"{name}: block {r} rate recovery equals py3gpp's")
        check(not ours[:2 * p["z"]].any(), f"{name}: punctured columns zero")
        image = model.harq_image(desc, ours)
        check(np.array_equal(image, pack_harq(ours[2 * p["z"]:2 * p["z"] + p["new_span"]])),
              f"{name}: block {r} HARQ image")

    # High-SNR decode through the job model
    sim = model.Model()
    llr_addr, out_addr = 0x2000_0003, 0x3000_0005
    llrs = chain.to_llrs(bits, 10.0, 3.0, rng)
    sim.write(llr_addr, llrs.tobytes())
    sim.write(out_addr - 8, bytes([0xA5] * ((a + 7) // 8 + 16)))
    desc = model.decode_descriptor(**dict(base, max_iter=10), early_term=True, llr_addr=llr_addr,
                                   out_addr=out_addr, cookie=0x1234 + index)
    result = sim.run_job(desc, index=index)
    words = result["words"]
    check(result["status"] == 0, f"{name}: decode status OK, got {model.STATUS_NAMES[result['status']]}")
    check(words[0] == 0x1234 + index and words[1] == index, f"{name}: cookie, status and index")
    check(np.array_equal(sim.read(out_addr, a // 8), np.packbits(tb)), f"{name}: payload equals the TB")
    check(np.array_equal(sim.read(out_addr - 8, 8), np.full(8, 0xA5)) and
          np.array_equal(sim.read(out_addr + a // 8, 8), np.full(8, 0xA5)), f"{name}: no byte outside written")
    iterations = [blk[0] for blk in result["blocks"]]
    check(all(blk[1] for blk in result["blocks"]) and max(iterations) <= 4,
          f"{name}: early termination at high SNR, iterations {iterations}")
    check(words[2] == 1 | (p["c"] << 8) | (max(iterations) << 16), f"{name}: result word 2")
    check(words[3] == sum(iterations) and words[4] == p["new_span"], f"{name}: iter_sum and span")
    cb_bits = sum(1 << r for r in range(p["c"]))
    check(sum(words[5 + w] << (32 * w) for w in range(5)) == cb_bits and not any(words[10:]),
          f"{name}: CB CRC bitmap")

    # The same job without early termination runs every iteration
    result = sim.run_job(model.decode_descriptor(**dict(base, max_iter=5), llr_addr=llr_addr, out_addr=out_addr))
    check(result["status"] == 0 and all(blk == (5, 0, 1) for blk in result["blocks"]),
          f"{name}: ET off runs max_iter")


def test_chain(rng):
    for index, case in enumerate(CHAIN_CASES):
        run_chain_case(case, rng, index)


# HARQ COMBINING
def test_harq_retransmissions(rng):
    """RV0, RV2, RV3, RV1 of one TB whose two blocks differ in E, combined and written back"""
    a, bg, qm, layers, g = 15880, 0, 4, 1, 19204
    tb = rng.integers(0, 2, a)
    sim = model.Model()
    harq_addr, llr_addr, out_addr = 0x80_0000, 0x10_0001, 0x20_0000
    totals = None
    span = 0
    for step, rv in enumerate((0, 2, 3, 1)):
        bits, _, _ = chain.transmit(tb, bg, qm, layers, rv, g)
        clean = (rng.integers(4, 16, g) * (1 - 2 * bits)).astype(np.int8)
        sim.write(llr_addr, clean.tobytes())
        desc = model.decode_descriptor(a, bg, qm, layers, rv, g, max_iter=4, early_term=True,
                                       harq_combine=step > 0, harq_writeback=True, harq_span=span,
                                       llr_addr=llr_addr, out_addr=out_addr, harq_addr=harq_addr)
        p = model.plan(desc)
        check([blk["e"] for blk in p["blocks"]] == [9600, 9604], "unequal E of 9,600 and 9,604")
        result = sim.run_job(desc, index=step)
        check(result["status"] == 0, f"retransmission RV{rv} decodes: {result['status']} {result['blocks']}")
        recovered = chain.rate_recover(clean.astype(float), a, bg, qm, layers, rv)
        totals = recovered if totals is None else [t + x for t, x in zip(totals, recovered)]
        span = result["words"][4]
        check(span == p["new_span"], f"RV{rv}: completion span")
        harq_writes = [w for w in result["writes"] if w[0] == "harq"]
        check(len(harq_writes) == p["c"], f"RV{rv}: one HARQ write per block")
        for r in range(p["c"]):
            expected = np.where(np.isinf(totals[r]), 31, np.clip(totals[r], -31, 31))[:span]
            image = sim.read(harq_addr + 64 * r * p["stride_beats"], 64 * (-(-span * 6 // 512)))
            check(np.array_equal(image, pack_harq(expected)), f"RV{rv}: block {r} HARQ buffer")
            check(harq_writes[r][1] == harq_addr + 64 * r * p["stride_beats"], f"RV{rv}: block {r} HARQ address")


def test_harq_low_snr(rng):
    """A first transmission that fails alone decodes after combining with RV2"""
    a, bg, qm, g = 3000, 1, 2, 4600
    tb = rng.integers(0, 2, a)
    sim = model.Model()
    statuses = []
    span = 0
    for step, rv in enumerate((0, 2)):
        bits, _, _ = chain.transmit(tb, bg, qm, 1, rv, g)
        sim.write(0x1000, chain.to_llrs(bits, 8.0, 6.5, np.random.default_rng(77 + step)).tobytes())
        desc = model.decode_descriptor(a, bg, qm, 1, rv, g, max_iter=20, early_term=True, harq_combine=step > 0,
                                       harq_writeback=True, harq_span=span, llr_addr=0x1000,
                                       out_addr=0x9000, harq_addr=0x40000)
        result = sim.run_job(desc)
        statuses.append(result["status"])
        span = result["words"][4]
    check(statuses == [1, 0], f"low SNR: CRC_FAIL alone, OK combined, got {statuses}")
    check(np.array_equal(sim.read(0x9000, a // 8), np.packbits(tb)), "low SNR: combined payload")


# REFERENCE DECODER FROM THE SPECIFICATION TEXT
def spec_decode(inputs, bg, z, rows, max_iter, early_term, crc_name, k_prime):
    graph = _load_basegraph(chain.lifting_set(z), bg + 1).astype(int)
    columns = (10 if bg else 22) + rows
    app = inputs[:columns * z].astype(np.int64).copy()
    messages = {}
    lanes = np.arange(z)
    for iteration in range(1, max_iter + 1):
        even, changed = True, False
        for m in range(rows):
            row = [c for c in range(graph.shape[1]) if graph[m, c] >= 0]
            where = {c: c * z + (lanes + graph[m, c] % z) % z for c in row}
            q = {c: np.clip(app[where[c]] - messages.get((m, c), 0), -127, 127) for c in row}
            magnitudes = np.array([np.abs(q[c]) for c in row])
            first = np.argmin(magnitudes, axis=0)
            min1 = magnitudes.min(axis=0)
            if len(row) > 1:
                others = magnitudes.copy()
                others[first, lanes] = 10 ** 6
                min2 = others.min(axis=0)
            else:
                min2 = np.full(z, 127)
            negative = np.bitwise_xor.reduce(np.array([q[c] < 0 for c in row]), axis=0)
            parity = np.zeros(z, bool)
            for i, c in enumerate(row):
                magnitude = np.minimum(31, (3 * np.where(first == i, min2, min1)) // 4)
                message = np.where(negative ^ (q[c] < 0), -magnitude, magnitude)
                value = np.clip(q[c] + message, -127, 127)
                changed |= bool(np.any((value < 0) != (app[where[c]] < 0)))
                parity ^= value < 0
                app[where[c]] = value
                messages[(m, c)] = message
            even &= not parity.any()
        if early_term and even and not changed:
            bits = (app[:k_prime] < 0).astype(int)
            if not nrCRCEncode(bits, crc_name)[k_prime:].any():
                return bits, iteration, True
    return (app[:k_prime] < 0).astype(int), max_iter, False


def test_decoder_against_spec(rng):
    for trial in range(16):
        bg = trial % 2
        z = int(rng.choice([2, 3, 5, 7, 9, 11, 13, 15, 24]))
        rows = int(rng.integers(4, 12))
        columns = (10 if bg else 22) + rows
        k_prime = (10 if bg else 22) * z - int(rng.integers(0, z))
        style = trial % 4
        if style == 0:
            inputs = rng.integers(-31, 32, columns * z)
        elif style == 1:
            inputs = rng.choice([-31, 31], columns * z)
        else:
            inputs = np.clip(np.rint(rng.normal(6, 7 if style == 2 else 4, columns * z)), -31, 31).astype(int)
        inputs[:2 * z] = 0
        inputs[k_prime:(10 if bg else 22) * z] = 31
        for early_term in (False, True):
            crc_name = "24B" if trial % 3 else "16"
            crc_sel = model.CRC_SEL_CB24B if crc_name == "24B" else model.CRC_SEL_TB16
            bits, iterations, converged = model.decode(inputs, bg, z, rows, 6, early_term, crc_sel, k_prime)
            ref_bits, ref_iterations, ref_converged = spec_decode(inputs, bg, z, rows, 6, early_term,
                                                                  crc_name, k_prime)
            check(np.array_equal(bits[0], ref_bits) and iterations[0] == ref_iterations and
                  bool(converged[0]) == ref_converged,
                  f"decoder equals the spec reference: BG{bg + 1} Z={z} rows={rows} style={style} ET={early_term}")

    # Early termination after more than one iteration, on a CRC-protected codeword
    a, bg, qm, g = 200, 1, 2, 700
    tb = rng.integers(0, 2, a)
    bits, _, _ = chain.transmit(tb, bg, qm, 1, 0, g)
    desc = model.decode_descriptor(a, bg, qm, 1, 0, g, max_iter=20, early_term=True)
    p = model.plan(desc)
    counts = []
    for seed in range(12):
        llrs = chain.to_llrs(bits, 4.0, 4.5, np.random.default_rng(seed))
        inputs = model.rate_recover_block(desc, 0, llrs)[:(p["kb_graph"] + p["rows"]) * p["z"]]
        ours = model.decode(inputs, bg, p["z"], p["rows"], 20, True, p["crc_sel"], p["k_prime"])
        ref = spec_decode(inputs, bg, p["z"], p["rows"], 20, True, "16", p["k_prime"])
        check(np.array_equal(ours[0][0], ref[0]) and ours[1][0] == ref[1] and bool(ours[2][0]) == ref[2],
              f"ET on a noisy codeword equals the spec reference, seed {seed}")
        counts.append(int(ours[1][0]))
    check(max(counts) > 2, f"some noisy codewords need several iterations: {counts}")


def test_decoder_properties(rng):
    bg, z, rows = 0, 64, 10
    columns = 22 + rows
    for max_iter in (1, 3, 8, 20):
        inputs = np.clip(np.rint(rng.normal(3, 8, columns * z)), -31, 31).astype(np.int8)
        _, iterations, converged = model.decode(inputs, bg, z, rows, max_iter, False)
        check(iterations[0] == max_iter and not converged[0], f"ET off gives max_iter={max_iter}")

    # Saturated all-zero codeword: stops after one iteration, or runs the limit with ET off
    clean = np.full(columns * z, 31, np.int8)
    clean[:2 * z] = 0
    bits, iterations, converged = model.decode(clean, bg, z, rows, 20, True)
    check(iterations[0] == 1 and converged[0] and not bits.any(), "saturated clean input stops at iteration 1")
    bits, iterations, converged = model.decode(clean, bg, z, rows, 20, False)
    check(iterations[0] == 20 and not bits.any(), "saturated clean input, ET off, 20 iterations")

    # Every input at -31 is not a codeword when rows have odd degree
    inverted = -clean
    bits, iterations, converged = model.decode(inverted, bg, z, rows, 4, True)
    check(not converged[0] and iterations[0] == 4, "all-negative input does not converge")

    # LLR bytes of -128 and 127 clamp on entry
    desc = model.decode_descriptor(24, 0, 2, 1, 0, 200)
    extreme = np.where(np.arange(200) % 2, -128, 127).astype(np.int8)
    recovered = model.rate_recover_block(desc, 0, extreme)
    check(recovered.max() == 31 and recovered.min() == -31, "entry clamp to 31")


# JOB SEMANTICS
def zero_tb_job(sim, a, bg, index=0, flags=None, harq_addr=0x100000, llr_addr=0x10, out_addr=0x800000,
                max_iter=4, negate_blocks=()):
    """An all-zero TB: every CRC is zero, so the all-zero codeword is valid"""
    flags = flags or {}
    p = model.plan(model.decode_descriptor(a, bg, 2, 1, 0, 8))
    g = 2 * max(p["c"], int(1.3 * (p["b"] + 24 * p["c"]) / 2))
    llrs = np.full(g, 20, np.int8)
    desc = model.decode_descriptor(a, bg, 2, 1, 0, g, max_iter=max_iter, early_term=True, llr_addr=llr_addr,
                                   out_addr=out_addr, harq_addr=harq_addr, cookie=0xBEEF, **flags)
    p = model.plan(desc)
    for r in negate_blocks:
        blk = p["blocks"][r]
        llrs[blk["llr_addr"] - llr_addr:blk["llr_addr"] - llr_addr + blk["e"]] = -20
    sim.write(llr_addr, llrs.tobytes())
    return desc, p


def test_job_semantics():
    sim = model.Model()

    # Record layout for 152 blocks, with two blocks forced to fail
    desc, p = zero_tb_job(sim, 576360, 1, negate_blocks=(5, 151))
    check(p["c"] == 152, "A=576360 on BG2 gives 152 blocks")
    t0 = time.time()
    result = sim.run_job(desc, index=0xFFFF)
    words = result["words"]
    check(result["status"] == 1, "failed blocks give CRC_FAIL")
    check(words[0] == (0xBEEF | (1 << 16)) and words[1] == 0xFFFF, "cookie, status, desc_index")
    bitmap = sum(words[5 + w] << (32 * w) for w in range(5))
    check(bitmap == ((1 << 152) - 1) & ~((1 << 5) | (1 << 151)), "152-bit CB CRC bitmap")
    check((words[2] & 1) == 0 and (words[2] >> 8) & 0xFF == 152, "tb_crc_ok clear, num_cb 152")
    check((words[2] >> 16) & 0x1F == 4 and words[3] == 150 + 8, "iter_max and iter_sum")
    print(f"  152-block job: {time.time() - t0:.2f} s")

    # Largest TBS on BG1
    desc, p = zero_tb_job(sim, 1277992, 0, max_iter=1)
    result = sim.run_job(desc)
    check(p["c"] == 152 and result["status"] == 0 and result["words"][2] & 1, "largest TBS decodes")

    # INVALID_PARAM and FETCH_ERROR records
    bad = model.decode_descriptor(1004, 0, 2, 1, 0, 3000, cookie=0x77, out_addr=0x5000)
    result = sim.run_job(bad, index=9)
    check(result["status"] == 2 and result["words"][0] == 0x77 | (2 << 16) and result["words"][1] == 9
          and not any(result["words"][2:]) and not result["writes"], "INVALID_PARAM record, no writes")
    result = sim.run_job(bad, index=10, errors=model.ERROR_FETCH)
    check(result["status"] == 4 and result["words"][0] == 4 << 16 and result["words"][1] == 10
          and not any(result["words"][2:]), "FETCH_ERROR record with cookie 0")
    # The same words on the encode rings: A = 1,004 is no multiple of 8 on ring 1, and A = 236 on ring 3
    for ring in (1, 3):
        result = sim.run_job(bad, index=3, ring=ring)
        check(result["status"] == 2 and result["words"][0] == 0x77 | (2 << 16) and not any(result["words"][2:])
              and not result["writes"], f"ring {ring} INVALID_PARAM record")

    # Precedence: INVALID_PARAM over AXI_ERROR
    result = sim.run_job(bad, errors=model.ERROR_LLR_READ)
    check(result["status"] == 2, "INVALID_PARAM before AXI_ERROR")

    # Poisoning, HARQ_DEP and clearing
    sim = model.Model()
    region0 = 0x100000
    desc, p = zero_tb_job(sim, 2000, 0, flags=dict(harq_writeback=True), harq_addr=region0)
    region_size = 64 * p["c"] * p["stride_beats"]
    result = sim.run_job(desc, errors=model.ERROR_LLR_READ)
    check(result["status"] == 3 and result["poisoned"] and not result["writes_exact"], "LLR error poisons")
    check(sim.harq_regions() == [(region0, region0 + region_size)], "poisoned region recorded")

    before = sim.read(0x800000, 250).copy()
    desc, _ = zero_tb_job(sim, 2000, 0, flags=dict(harq_combine=True, harq_writeback=True, harq_span=100),
                          harq_addr=region0)
    result = sim.run_job(desc)
    check(result["status"] == 5 and not result["writes"] and not result["result_defined"],
          "combining from a poisoned region gives HARQ_DEP with no writes")
    check(np.array_equal(sim.read(0x800000, 250), before), "HARQ_DEP writes no payload")
    result = sim.run_job(desc, errors=model.ERROR_PAYLOAD_WRITE)
    check(result["status"] == 3, "AXI_ERROR before HARQ_DEP")

    desc, _ = zero_tb_job(sim, 2000, 0, flags=dict(harq_combine=True, harq_span=100), harq_addr=region0 + region_size)
    check(sim.run_job(desc)["status"] == 0, "combining next to a poisoned region is unaffected")

    desc, _ = zero_tb_job(sim, 2000, 0, flags=dict(harq_writeback=True), harq_addr=region0 + 0x40)
    result = sim.run_job(desc, errors=model.ERROR_PAYLOAD_WRITE)
    check(result["status"] == 3 and not result["poisoned"] and sim.harq_regions() == [(region0, region0 + 0x40)],
          "payload write error after a whole write-back poisons nothing, and the write-back trims the entry's end")

    desc, _ = zero_tb_job(sim, 2000, 0, flags=dict(harq_combine=True, harq_writeback=True, harq_span=100),
                          harq_addr=0x3000000)
    result = sim.run_job(desc, errors=model.ERROR_PAYLOAD_WRITE)
    check(result["status"] == 3 and not result["poisoned"] and len(sim.harq_regions()) == 1,
          "combining job with a late payload error neither poisons nor clears")

    desc, _ = zero_tb_job(sim, 2000, 0, flags=dict(harq_writeback=True), harq_addr=region0)
    result = sim.run_job(desc)
    check(result["status"] == 0 and sim.harq_regions() == [], "a clean write-back clears the region")

    # Skipped write-back after an early payload error
    desc, p = zero_tb_job(sim, 39976, 0, flags=dict(harq_writeback=True), harq_addr=0x2000000)
    region = (0x2000000, 0x2000000 + 64 * p["c"] * p["stride_beats"])
    result = sim.run_job(desc, errors=model.ERROR_PAYLOAD_WRITE | model.WRITEBACK_INCOMPLETE)
    check(p["c"] > 1 and result["status"] == 3 and result["poisoned"] and sim.harq_regions() == [region],
          "payload error with skipped write-back poisons")
    desc, _ = zero_tb_job(sim, 39976, 0, flags=dict(harq_combine=True, harq_writeback=True, harq_span=100),
                          harq_addr=0x2000000)
    check(sim.run_job(desc, errors=model.WRITEBACK_INCOMPLETE)["status"] == 5 and sim.harq_regions() == [region],
          "HARQ_DEP job writes nothing and adds no entry")
    desc, _ = zero_tb_job(sim, 39976, 0, flags=dict(harq_writeback=True), harq_addr=0x2000000)
    result = sim.run_job(desc, errors=model.ERROR_PAYLOAD_WRITE)
    check(result["status"] == 3 and not result["poisoned"] and sim.harq_regions() == [],
          "payload error after a whole write-back still clears")
    result = sim.run_job(desc, errors=model.WRITEBACK_INCOMPLETE)
    check(result["poisoned"] and sim.harq_regions() == [region], "skipped write-back alone poisons")
    result = sim.run_job(desc, errors=model.ERROR_HARQ_WRITE)
    check(result["poisoned"] and sim.harq_regions() == [region, region],
          "failed write-back adds an entry and clears none")
    desc, _ = zero_tb_job(sim, 39976, 0, harq_addr=0x2000000)
    result = sim.run_job(desc, errors=model.ERROR_PAYLOAD_WRITE | model.WRITEBACK_INCOMPLETE)
    check(not result["poisoned"] and len(sim.harq_regions()) == 2, "no write-back, no poison and no clear")
    desc, _ = zero_tb_job(sim, 39976, 0, flags=dict(harq_writeback=True), harq_addr=0x2000000)
    check(sim.run_job(desc)["status"] == 0 and sim.harq_regions() == [], "a clean write-back clears both entries")

    desc, _ = zero_tb_job(sim, 2000, 0, flags=dict(harq_combine=True, harq_writeback=True, harq_span=100),
                          harq_addr=region0)
    check(sim.run_job(desc)["status"] == 0, "combining after the clear")

    # Eight entries, then the sticky flag
    for i in range(8):
        desc, _ = zero_tb_job(sim, 2000, 0, flags=dict(harq_writeback=True), harq_addr=0x4000000 + i * 0x10000)
        sim.run_job(desc, errors=model.ERROR_HARQ_WRITE)
    check(len(sim.harq_regions()) == 8 and not sim.harq_sticky(), "eight poisoned regions held")
    desc, _ = zero_tb_job(sim, 2000, 0, flags=dict(harq_writeback=True), harq_addr=0x5000000)
    sim.run_job(desc, errors=model.ERROR_HARQ_READ)
    check(sim.harq_sticky(), "ninth poisoned region sets the sticky flag")
    desc, _ = zero_tb_job(sim, 2000, 0, flags=dict(harq_combine=True, harq_span=10), harq_addr=0x7000000)
    check(sim.run_job(desc)["status"] == 5, "sticky flag fails every combining job")
    desc, _ = zero_tb_job(sim, 2000, 0, harq_addr=0x7000000)
    check(sim.run_job(desc)["status"] == 0, "sticky flag spares non-combining jobs")
    sim.harq_clear()
    desc, _ = zero_tb_job(sim, 2000, 0, flags=dict(harq_combine=True, harq_span=10), harq_addr=0x4000000)
    check(sim.run_job(desc)["status"] == 0 and not sim.harq_sticky(), "HARQ_CTRL clear restores combining")

    # Error without write-back poisons nothing
    desc, _ = zero_tb_job(sim, 2000, 0, harq_addr=0x4000000)
    result = sim.run_job(desc, errors=model.ERROR_LLR_READ)
    check(result["status"] == 3 and sim.harq_regions() == [], "no write-back, no poison")


def main():
    start = time.time()
    rng = np.random.default_rng(2024)
    print(f"base graphs from {model.base_graph_folder()}")
    for test in (test_tables, test_crc, test_planner, test_descriptor_checks, test_build_lanes, test_plan_fields,
                 test_repetition_order, test_chain, test_harq_retransmissions, test_harq_low_snr,
                 test_decoder_against_spec, test_decoder_properties, test_job_semantics):
        t0 = time.time()
        before = failed
        if test.__code__.co_argcount:
            test(rng)
        else:
            test()
        print(f"{test.__name__}: {'ok' if failed == before else 'FAILED'} ({time.time() - t0:.1f} s)")
    print(f"model self-checks took {time.time() - start:.1f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(main())
