# Self-tests of the reference model, the generated programs and the checker.
import json
import multiprocessing
import os
import random
import shutil
import tempfile
import time
import traceback
import zlib

import cases
import enable
import expect
import hdlc
import hostmem
import hostprog
import mdh_check
import mdh_model
from tdm import MapTimeline, demap, map_lines, write_hex, read_hex

TESTS = []


def test(fn):
    TESTS.append(fn)
    return fn


# --- framing ------------------------------------------------------------------------

@test
def fcs_check_values():
    assert hdlc.fcs16(b'123456789') == 0x906E
    assert hdlc.fcs32(b'123456789') == zlib.crc32(b'123456789') == 0xCBF43926
    assert hdlc.fcs_octets(b'123456789', 16) == bytes((0x6E, 0x90))
    assert hdlc.fcs_octets(b'123456789', 32) == bytes((0x26, 0x39, 0xF4, 0xCB))


@test
def fcs_residues():
    rng = random.Random(11)
    for n in list(range(0, 40)) + [1500]:
        d = bytes(rng.getrandbits(8) for _ in range(n))
        assert hdlc.crc16_reg(d + hdlc.fcs_octets(d, 16)) == 0xF0B8
        assert hdlc.crc32_reg(d + hdlc.fcs_octets(d, 32)) == 0xDEBB20E3
        bits = hdlc.bytes_to_bits(d)
        assert hdlc.crc_bits(bits, 16) == hdlc.crc16_reg(d)
        assert hdlc.crc_bits(bits, 32) == hdlc.crc32_reg(d)
        bad = bytearray(d + hdlc.fcs_octets(d, 16))
        bad[rng.randrange(len(bad))] ^= 1 << rng.randrange(8)
        assert hdlc.crc16_reg(bad) != 0xF0B8


@test
def fast_crc_and_stuffing_equal_tables():
    rng = random.Random(21)
    for n in range(0, 300, 7):
        d = rng.randbytes(n)
        reg = rng.getrandbits(16)
        assert hdlc.crc16_reg(d, reg) == hdlc.crc16_reg_table(d, reg)
        for run in range(5):
            heavy = bytes(rng.choice((0xFF, 0x7E, 0x1F, 0xF8, rng.getrandbits(8)))
                          for _ in range(n))
            a, ra = hdlc.stuff_bytes(heavy, run)
            b, rb = hdlc.stuff_bytes_table(heavy, run)
            assert list(a) == b and ra == rb, (n, run)


@test
def payload_7eff_share():
    rng = random.Random(31)
    data = cases.make_payload('7eff:0.02', 200000, rng)
    hits = sum(1 for b in data if b in (0x7E, 0xFF))
    assert 0.018 < hits / len(data) < 0.022 and data.count(0x7E) and data.count(0xFF)


@test
def zero_insertion():
    bits, run = hdlc.stuff_bytes(b'\xff\x03')
    assert ''.join(map(str, bits)) == '11111' '0' '11111' '0' '000000' and run == 0
    rng = random.Random(5)
    for _ in range(200):
        d = bytes(rng.choice((0xFF, 0x7E, 0x3F, 0xFC, rng.getrandbits(8)))
                  for _ in range(rng.randint(1, 40)))
        run = rng.randint(0, 4)
        s, _ = hdlc.stuff_bytes(d, run)
        s2, _ = hdlc.stuff_bits(hdlc.bytes_to_bits(d), run)
        assert list(s) == s2
        text = '1' * run + ''.join(map(str, s))
        assert '111111' not in text
        # removing the zeros restores the data (with the carried run in front)
        assert hdlc.destuff([1] * run + list(s))[run:] == hdlc.bytes_to_bits(d)


def random_frames(rng, n, width):
    out = []
    for _ in range(n):
        style = rng.choice(['random', 'heavy', '7e', 'ff', 'zeros'])
        length = rng.choice([1, 2, 3, rng.randint(1, 80), rng.randint(100, 400)])
        out.append(cases.make_payload(style, length, rng))
    return out


def write_frames(rng, frames, width, w=None):
    """Frames with random gaps; returns the writer and the expected octets."""
    w = w or hdlc.LineWriter()
    w.ones(rng.randint(0, 20))
    w.flags(1)
    want = []
    for p in frames:
        r = rng.random()
        if r < 0.2:
            w.bits.extend((1, 1, 1, 1, 1, 1, 0) * rng.randint(1, 3))     # shared zeros
        elif r < 0.35:
            w.flags(rng.randint(1, 4))
        elif r < 0.45:
            w.ones(rng.randint(7, 30))
            w.flags(rng.randint(1, 2))
        w.run = 0
        w.frame_body(p, width)
        w.flags(1)
        want.append(bytes(p) + hdlc.fcs_octets(p, width))
    w.ones(9)
    return w, want


@test
def encode_decode_random():
    for seed in range(40):
        rng = random.Random(seed)
        width = rng.choice((16, 32))
        frames = random_frames(rng, 25, width)
        w, want = write_frames(rng, frames, width)
        got = hdlc.decode(w.bits)
        assert [f.kind for f in got] == ['close'] * len(want), seed
        assert [f.octets for f in got] == want, seed
        for f in got:
            st = hdlc.frame_fields(f, width, 0)
            assert not (st['fcs_err'] or st['len_viol'] or st['non_octet'])


@test
def fast_decoder_equals_bit_decoder():
    """The run-based decoder and the bit-level receiver agree, on frames and on
    random bit garbage."""
    for seed in range(60):
        rng = random.Random(900 + seed)
        if seed % 3:
            w, _ = write_frames(rng, random_frames(rng, 10, 16), rng.choice((16, 32)))
            bits = w.bits
            for _ in range(rng.randint(0, 6)):
                k = rng.randrange(len(bits))
                bits[k] ^= 1
        else:
            p = rng.choice((0.5, 0.8, 0.9))
            bits = [int(rng.random() < p) for _ in range(3000)]
        a = [(f.kind, f.octets, f.tail_n, f.end, f.flags_before) for f in hdlc.decode(bits)]
        b = [(f.kind, f.octets, f.tail_n, f.end, f.flags_before)
             for f in hdlc.decode_fast(bytes(bits))]
        assert a == b, seed


@test
def encode_map_decode_random():
    """Random multi-slot, Nx56 and odd-mask channels through the mapper,
    with map changes, back to frames."""
    for seed in range(12):
        rng = random.Random(100 + seed)
        H, S = 2, 32
        tl = MapTimeline(H, S)
        free = {h: list(range(S)) for h in range(H)}
        for h in free:
            rng.shuffle(free[h])
        init = {}
        for c in range(6):
            h = rng.randrange(H)
            width = rng.choice((1, 2, 3, 5, 8))
            mask = rng.choice((0xFF, 0xFF, 0x7F, 0x0F, 0x81, 0xFE))
            init[c] = (h, [(free[h].pop(), mask) for _ in range(width)])
        tl.set_initial(init)
        nframes = 120
        for f in sorted(rng.sample(range(5, 100), 4)):
            c = rng.randrange(6)
            h = init[c][0]
            used = set(s for cc, (hh, sl) in init.items() if hh == h and cc != c for s, _ in sl)
            pool = [s for s in range(S) if s not in used]
            width = rng.randint(1, min(6, len(pool)))
            new = [(s, rng.choice((0xFF, 0x7F, 0x3C))) for s in rng.sample(pool, width)]
            tl.change(h, f, {c: new})
            init[c] = (h, new)
        cap = tl.capacity(nframes)
        streams, want = {}, {}
        for c in cap:
            width = rng.choice((16, 32))
            room = cap[c][nframes]
            frames = []
            for p in random_frames(rng, 8, width):
                trial = random.Random(seed * 7 + c)
                w, _ = write_frames(trial, frames + [p], width)
                if len(w) > room:
                    break
                frames.append(p)
            w, want[c] = write_frames(random.Random(seed * 7 + c), frames, width)
            w.ones(room - len(w))
            streams[c] = (w.bits, width)
        lines = map_lines(tl, {c: s for c, (s, _) in streams.items()}, nframes,
                          lambda h, f, s: rng.getrandbits(8))
        back = demap(tl, lines)
        for c, (bits, width) in streams.items():
            assert back[c] == bytes(bits), (seed, c)
            got = [f.octets for f in hdlc.decode(back[c])]
            assert got == want[c], (seed, c)


@test
def mapper_round_trip_changes():
    rng = random.Random(7)
    tl = MapTimeline(2, 32)
    tl.set_initial({0: (0, [(1, 0xFF), (2, 0x7F)]), 1: (1, [(0, 0x0F)]), 2: (0, [(9, 0xFF)])})
    tl.change(0, 3, {0: [(5, 0xFF)], 2: [(1, 0xFF), (2, 0x81)]})
    tl.change(0, 7, {0: [], 2: [(30, 0x7F)]})
    tl.change(0, 9, {0: [(0, 0xFF), (31, 0xFE)]})
    cap = tl.capacity(12)
    assert cap[0][4] == 15 * 3 + 8 and cap[0][9] == cap[0][7]
    streams = {c: [rng.getrandbits(1) for _ in range(cap[c][12])] for c in cap}
    lines = map_lines(tl, streams, 12, lambda h, f, s: rng.getrandbits(8))
    assert lines[0][0 * 32 + 9] & 0xFF in range(256)
    back = demap(tl, lines)
    assert all(back[c] == bytes(streams[c]) for c in streams)
    # unmapped slots idle at 0xFF, unused mask bits are the fill
    assert lines[0][8 * 32 + 3] == 0xFF


@test
def line_position_matches_mapper():
    """A stream bit's line position, as the latency uses it, is where the
    mapper puts it (through map changes and odd masks)."""
    sc = cases.expand('map_swap', 'minimal')
    rng = random.Random(8)
    for c in sorted(sc.rx_cap)[:4]:
        cap = sc.rx_cap[c]
        for _ in range(20):
            k = rng.randrange(cap[sc.nframes])
            bits = [1] * cap[sc.nframes]
            bits[k] = 0
            lines = map_lines(sc.rx_map, {c: bits}, sc.nframes)
            h = sc.rx_hwy[c]
            pos = next(i for i, b in enumerate(lines[h]) if b != 0xFF)
            f, s = divmod(pos, sc.S)
            i = next(i for i in range(8) if not (lines[h][pos] >> i) & 1)
            assert expect.line_position(sc, c, k) == (f, 8 * s + i)


@test
def shared_flags_and_zeros():
    w = hdlc.LineWriter()
    w.flags(3)
    w.frame_body(b'\x01', 16)
    w.flags(1)                                     # single shared flag
    w.frame_body(b'\x02', 16)
    w.flags(1)
    w.bits.extend((1, 1, 1, 1, 1, 1, 0))           # next flag shares the zero
    w.run = 0
    w.frame_body(b'\x03', 32)
    w.flags(1)
    w.bits.extend((1, 1, 1, 1, 1, 1, 0) * 3)       # empty frames between shared zeros
    w.flags(2)
    w.ones(15)
    got = hdlc.decode(w.bits)
    assert [f.octets for f in got] == [b'\x01' + hdlc.fcs_octets(b'\x01', 16),
                                       b'\x02' + hdlc.fcs_octets(b'\x02', 16),
                                       b'\x03' + hdlc.fcs_octets(b'\x03', 32)]
    # two flag completions in one octet: 0111111 0 111111 0 (bits 0 and 7)
    got = hdlc.decode([1] * 8 + [0, 1, 1, 1, 1, 1, 1, 0, 1, 1, 1, 1, 1, 1, 0] + [1] * 9)
    assert got == []


@test
def aborts_and_status():
    def one(build, width=16, max_len=0):
        w = hdlc.LineWriter()
        w.flags(2)
        build(w)
        w.ones(16)
        fr = hdlc.decode(w.bits)
        return [(f.kind, hdlc.frame_fields(f, width, max_len), f) for f in fr]

    r = one(lambda w: w.frame_body(b'abcdef', 16, abort_after=4))
    assert len(r) == 1 and r[0][0] == 'abort' and r[0][2].octets == b'abcd'
    f = r[0][1]
    assert f['abort'] and not f['fcs_err'] and not f['non_octet'] and f['stored'] == 4
    assert one(lambda w: w.frame_body(b'abc', 16, abort_after=0)) == []  # flag then 7 ones
    r = one(lambda w: (w.frame_body(b'xyz', 16, extra_bits=(1, 0, 1)), w.flags(1)))
    f = r[0][1]
    assert f['non_octet'] and f['fcs_err'] and r[0][2].tail_n == 3 and f['stored'] == 5
    r = one(lambda w: (w.frame_body(b'xyz', 32, bad_fcs=True), w.flags(1)), 32)
    assert r[0][1]['fcs_err'] and not r[0][1]['len_viol']
    r = one(lambda w: (w.frame_body(b'', 16), w.flags(1)))            # FCS only: short
    assert r[0][1]['len_viol'] and not r[0][1]['fcs_err']
    r = one(lambda w: (w.frame_body(b'q' * 30, 16), w.flags(1)), 16, 20)
    assert r[0][1]['len_viol'] and r[0][1]['stored'] == 20 and not r[0][1]['fcs_err']
    r = one(lambda w: (w.frame_body(None, 16, raw_bits=[1, 0, 1]), w.flags(1)))
    assert r[0][1]['non_octet'] and r[0][1]['stored'] == 0 and r[0][1]['len_viol']
    word = hdlc.status_word(5, abort=True)
    assert word == 5 | 1 << 17 | 1 << 30


def two_frames(flags_between):
    """A 40-octet frame of A, flags, one of B, a flag, idle ones."""
    w = hdlc.LineWriter()
    w.flags(1)
    w.frame_body(b'A' * 40, 16)
    w.flags(flags_between)
    w.frame_body(b'B' * 40, 16)
    w.flags(1)
    w.ones(20)
    return w


@test
def receiver_commands():
    w = two_frames(1)
    mid1 = 200
    got = hdlc.decode(w.bits, commands=[(mid1, 'stop')])
    assert len(got) == 1 and got[0].octets[:40] == b'A' * 40          # frame finishes
    got = hdlc.decode(w.bits, commands=[(mid1, 'abort')])
    assert len(got) == 1 and got[0].kind == 'cmd_abort' and len(got[0].octets) < 40
    got = hdlc.decode(w.bits, commands=[(mid1, 'reset')])
    assert got == []
    got = hdlc.decode(w.bits, commands=[(mid1, 'reset'), (mid1 + 10, 'start')])
    assert len(got) == 1 and got[0].octets[:2] == b'BB'


@test
def receiver_command_sequences():
    # architecture.rst, Commands on one receive stream: a stop runs until its frame end, the
    # command behind it is held, one more is refused at once; an abort or a reset
    # ends the stop and the held command; a kick is never held
    bits = two_frames(8).bits
    mid1 = 200
    end1 = hdlc.decode(bits)[0].end + 1         # just past the closing flag

    def run(cmds):
        rc = expect.RxCommands(bits, False, 3, True, 40)
        for idx, op, cmd in cmds:
            rc.command(op, cmd, idx)
        return [fr for _, fr in rc.finish()]

    stop, start = {}, {}
    got = run([(mid1, 'stop', stop), (mid1 + 10, 'start', start)])
    assert [fr.octets[:2] for fr in got] == [b'AA', b'BB']      # runs again after the stop
    assert stop['rx_done'] == end1 and start['rx_done'] == end1 + 3
    assert stop['result'] == start['result'] == 0
    stop, start, third = {}, {}, {}
    got = run([(mid1, 'stop', stop), (mid1 + 10, 'start', start), (mid1 + 20, 'stop', third)])
    assert [fr.octets[:2] for fr in got] == [b'AA', b'BB']      # the refused stop did nothing
    assert third['result'] == 2 and third['rx_done'] == mid1 + 20 and start['result'] == 0
    stop, start, abort = {}, {}, {}
    got = run([(mid1, 'stop', stop), (mid1 + 10, 'start', start), (mid1 + 20, 'abort', abort)])
    assert len(got) == 1 and got[0].kind == 'cmd_abort'
    assert stop['result'] == start['result'] == 1 and start['rx_done'] is None
    assert abort['result'] == 0 and abort['rx_done'] == mid1 + 20
    stop, start, reset = {}, {}, {}
    got = run([(mid1, 'stop', stop), (mid1, 'start', start), (mid1 + 10, 'reset', reset)])
    assert got == [] and stop['result'] == start['result'] == 1 and reset['result'] == 0
    stop, kick = {}, {}
    run([(mid1, 'stop', stop), (mid1 + 10, 'kick', kick), (mid1 + 20, 'start', {})])
    assert kick['rx_done'] == mid1 + 10 and kick['result'] == 0
    # back to back in a gap: the first may still run when a reset comes
    first, reset = {}, {}
    run([(end1 + 30, 'start', first), (end1 + 30, 'reset', reset), (end1 + 40, 'start', {})])
    assert first['result'] == (0, 1) and reset['result'] == 0
    # a command written near the end of the frame a stop waits for: open, refused
    for late in (end1 - 5, end1 + 2):
        try:
            run([(mid1, 'stop', {}), (late, 'start', {})])
        except cases.CaseError:
            continue
        raise AssertionError('command near a stop end at %d not refused' % late)


@test
def command_pairs_outcomes():
    """Expected outcomes of the pair cases, worked out by hand from architecture.rst, Commands."""
    pairs = [(a, b) for a in ('start', 'stop', 'abort', 'reset')
             for b in ('start', 'stop', 'abort', 'reset')]

    def cmd_done(g, d, c):
        # after the setup's reset and start (transmit: and the kick)
        return [e[3] for e in sorted(g.events, key=lambda e: e[4])
                if e[0] == expect.EV_CMD_DONE and e[1] == d and e[2] == c][2 + d:]

    # receive, back to back in a gap (5 frames) and in a long frame (6 frames): frames
    # in the last ring. Running after the pair: all; stopped: the two before the later
    # start are missed; a reset starts a new ring
    for name, n in (('cmd_pairs_rx_gap', 5), ('cmd_pairs_rx_frame', 6)):
        g = mdh_model.model(name, 'linecard')
        for c, (a, b) in enumerate(pairs):
            if 'reset' in (a, b):
                want = 4 if (a, b) == ('reset', 'start') else 2
            else:
                want = n if b == 'start' else n - 2
            assert len(g.rings[c][-1]) == want, (name, c, a, b, len(g.rings[c][-1]), want)
            assert not [e for e in g.events if e[0] == expect.EV_RING_EMPTY and e[2] == c]
        assert cmd_done(g, 0, 4) == [2, 1]                                  # stop, start
        assert cmd_done(g, 0, 3) == [(1, 0x11), 4, 1]                       # may have ended
        assert cmd_done(g, 0, 15) == [(4, 0x14), 4, 1]
        assert cmd_done(g, 0, 7) == ([(2, 0x12), 4, 1] if n == 5 else [0x12, 4, 1])
        # stop then abort: the abort ends the stop (RESULT 1) unless it was done
        assert cmd_done(g, 0, 6) == ([(2, 0x12), 3, 1] if n == 5 else [0x12, 3, 1])
    assert g.rings[4][-1][1]['status'] == 122                              # stop then start
    frame = g.rings[6][-1][1]                        # stop then abort: cut at once
    assert frame['status'] & 1 << 17 and frame['loose'] is not None
    fd = [e[3] for e in g.events if e[0] == expect.EV_FRAME_DONE and e[2] == 11]
    assert fd[1] == (0x8001, None)                   # abort then reset: status may be lost
    g = mdh_model.model('cmd_pairs_rx_pending', 'linecard')
    assert [cmd_done(g, 0, c) for c in range(4)] == [[2, 1], [2, 2, 1], [0x12, 3, 1],
                                                     [0x12, 4, 1]]
    assert [len(g.rings[c][-1]) for c in range(4)] == [6, 4, 4, 2]

    def items(g, c):
        return [len(x) // 2 if x != 'ABORT' else x for x in expect.tx_items_lines(g.timelines[c])]
    g = mdh_model.model('cmd_pairs_tx_frame', 'linecard')
    assert items(g, 0) == [20, 160, 48, 48] and items(g, 1) == [20, 160, 48, 48]
    assert items(g, 2) == [20, 'ABORT', 48, 48] and items(g, 3) == [20, 'ABORT', 30, 30]
    assert cmd_done(g, 1, 3) == [(1, 0x11), 4, 1, 5] and cmd_done(g, 1, 0) == [1, 1]
    for name in ('cmd_pairs_tx_stop', 'cmd_pairs_tx_pending'):
        g = mdh_model.model(name, 'linecard')
        # stop then abort: the abort ends the stop (RESULT 1) and cuts its frame
        assert items(g, 2) == [20, 'ABORT', 48, 48] and cmd_done(g, 1, 2) == [0x12, 3, 1, 5]
        assert items(g, 3) == [20, 'ABORT', 30, 30] and cmd_done(g, 1, 3) == [0x12, 4, 1, 5]
        assert cmd_done(g, 1, 0) == [2, 1, 5] and items(g, 0) == [20, 160, 48, 48]


@test
def cmd_done_order_check():
    # cmd_order: start, stop, abort and reset in command order; a kick and a refused
    # command are posted at once, so they may come anywhere (architecture.rst, Commands)
    exp = [(6, 0, 1, x) for x in (0x04, 0x01, 0x02, 0x05, 0x22, (0x01, 0x11))]

    def fails(got):
        f = []
        mdh_check.compare_events(exp, [(6, 0, 1, x) for x in got], set(), f, True)
        return f
    assert not fails([0x04, 0x22, 0x05, 0x01, 0x02, 0x11])
    assert not fails([0x04, 0x01, 0x02, 0x01, 0x22, 0x05])
    assert fails([0x04, 0x02, 0x01, 0x05, 0x22, 0x11])           # stop before start
    assert fails([0x04, 0x01, 0x02, 0x05, 0x11])                 # the refusal missing
    assert fails([0x04, 0x01, 0x02, 0x05, 0x05, 0x22, 0x11])     # a kick too many


@test
def pool_overrun_and_lost():
    rng = random.Random(3)

    class Sc:
        pass
    o = {'rx': {'units': 2, 'thresh': 0, 'desc_limit': 1, 'max_len': 0}}
    w = hdlc.LineWriter()
    w.flags(1)
    for p in (b'a' * 10, b'b' * 100, b'c' * 8, b'd' * 8):
        w.frame_body(p, 16)
        w.flags(1)
    frames = hdlc.decode(w.bits, record_pos=True)
    res, parks = expect.pool_model(frames, o, Sc(), [])
    # 8 words, all usable (lap bit), one kept for the status: 7 data words;
    # the region is then full, so the next frames find no room for a status
    assert res[0] == (12, False) and res[1] == (28, True) and res[2] is None and res[3] is None
    # the only descriptor is used by frame 0: the ring runs dry there (data
    # waiting or not) and the channel stays parked while frames are lost
    assert parks == [frames[0].end]
    res, parks = expect.pool_model(frames, o, Sc(), [frames[2].end - 5])
    assert res[2] is not None and res[3] is not None
    # dry at the limit, then again after the last refilled descriptor
    assert parks == [frames[0].end, frames[3].end]
    o['rx']['units'] = 1
    res, _ = expect.pool_model(frames, o, Sc(), [])
    assert res[1] == (12, True) and res[2] is None


@test
def ring_empty_parks():
    # one park when the ring runs dry after its last frame, whether or not
    # data are waiting; a kick on the dry ring parks (and posts) again
    assert expect.ring_parks([10, 20], 0, None, []) == [20]
    assert expect.ring_parks([10, 20], 0, None, [(15, False)]) == [20]
    assert expect.ring_parks([10, 20], 0, None, [(30, False), (40, False)]) == [20, 30, 40]
    # no descriptor at all: the first service parks; a refill with nothing
    # new parks again; a refill with descriptors lets the frames through
    assert expect.ring_parks([10, 20], 5, 0, [(25, True)]) == [5, 25]
    assert expect.ring_parks([], 5, 0, [(25, True)]) == [5, 25]
    assert expect.ring_parks([10, 20, 30], 5, 1, [(25, True)]) == [10, 30]
    assert expect.ring_parks([], None, None, [(25, False)]) == []


@test
def cut_frame_parks_empty_ring():
    # a ring epoch whose only frame the reset cuts holds no descriptor: the
    # first service (THRESH words) finds OWN = 0 and parks, RING_EMPTY, before
    # the reset; a channel with frames of its own parks after its last one
    g = mdh_model.model('reset_traffic', 'minimal')
    parks = {c: sorted(e[4] for e in g.events if e[0] == expect.EV_RING_EMPTY and e[1] == 0
                       and e[2] == c) for c in g.rings}
    for c in (0, 3, 5):
        assert not g.rings[c][0] and len(parks[c]) == 2 and parks[c][0] < 40, (c, parks[c])
    for c in (2, 6, 7):
        assert g.rings[c][0] and len(parks[c]) == 2 and parks[c][0] < 40, (c, parks[c])


@test
def clk_loss_posts_loa():
    evs = [(expect.EV_CLK_LOSS, 0, 1, 1, 70.0), (expect.EV_CLK_LOSS, 0, 1, 0, 70.2),
           (expect.EV_LOA, 0, 1, 1, 43.0)]
    assert expect.clk_loss_loa(evs) == [(expect.EV_LOA, 0, 1, 1, 70.0)]
    assert expect.clk_loss_loa(evs + [(expect.EV_LOA, 0, 1, 1, 70.0)]) == []


@test
def tx_reset_cut_ends_in_idle():
    # a frame cut by a reset: its symbols so far, then all-ones idle (no
    # abort symbol), which the far end sees as an abort
    class Tl:
        tx = {'idle': 'ones', 'fcs': 16}
        mf = 1
    payload = bytes(range(0x40, 0x60))
    for wb in (True, False):
        Tl.out = [{'kind': 'abort', 'payload': payload, 's': 40, 'e': 40 + 8 * 20, 'wb': wb}]
        bits = expect.synth_tx_stream(None, Tl, 400)
        data = hdlc.stuff_bytes(payload[:19])[0]
        at = 40 + len(data)
        assert bits[40:at] == list(data)
        tail = bits[at:at + 8]
        assert tail == (list(hdlc.ABORT) if wb else [1] * 8), (wb, tail)
        assert mdh_check.tx_decode(bits, 16, 1) == ['ABORT']


@test
def revised_event_rules_in_cases():
    """Receive RING_EMPTY, LOA with CLK_LOSS, the overrun length of the
    revised documents, worked out by hand for the directed cases."""
    def count(g, t, d, c, info=None):
        return [e[3] for e in sorted(g.events, key=lambda e: e[4])
                if e[0] == t and e[1] == d and e[2] == c and (info is None or e[3] == info)]
    for cfg in ('linecard', 'minimal'):
        g = mdh_model.model('cmd', cfg)
        # dry after the last frame; a reset starts a new ring, dry again
        assert [len(count(g, expect.EV_RING_EMPTY, 0, c)) for c in (0, 1, 2, 6, 7)] == \
            [1, 1, 2, 1, 2], cfg
        # transmit channel 6: dry, then the kick at frame 20 parks again
        assert len(count(g, expect.EV_RING_EMPTY, 1, 6)) == 2
        g = mdh_model.model('ring_empty', cfg)
        assert len(count(g, expect.EV_RING_EMPTY, 0, 2)) == 2
        assert len(count(g, expect.EV_RING_EMPTY, 0, 5)) == 1
        ovr = [e for e in g.rings[2][0] if e['status'] & 1 << 20]
        assert len(ovr) == 1 and ovr[0]['status'] & 0x3FFF == 4 * (8 - 1)
        g = mdh_model.model('fp_faults', cfg)
        assert count(g, expect.EV_LOA, 0, 1) == [0, 1, 0, 1, 0]
        assert count(g, expect.EV_CLK_LOSS, 0, 1) == [1, 0]


@test
def tx_underrun_expectation():
    # a held read in frame k's buffer: frame k aborts after 4 * word octets, one
    # UNDERRUN with INFO = k (sent count), every descriptor written back, the
    # hold and the UNDERRUN count in the targets; later frames intact
    for config in ('minimal', 'linecard'):
        g = mdh_model.model('tx_underrun', config)
        u = g.sc.underruns[0]
        c, k, w = u['chan'], u['frame'], u['word']
        tl = g.timelines[c]
        kinds = [it['kind'] for it in tl.out]
        assert kinds == ['frame'] * k + ['abort'] + ['frame'] * (len(tl.ring) - k - 1), kinds
        assert all(it['wb'] for it in tl.out) and tl.out[k]['prefix'] == 4 * w
        assert [bytes(it['payload']) for it in tl.out] == [bytes(p) for p in tl.ring]
        und = [ev for ev in g.events if ev[0] == expect.EV_UNDERRUN]
        assert [ev[:4] for ev in und] == [(expect.EV_UNDERRUN, 1, c, k)], und
        assert not any(it['kind'] == 'abort' for c2, t2 in g.timelines.items() if c2 != c
                       for it in t2.out)
        addr = g.layout['tx_plan'][c]['bufs'][0][k][0] + 4 * w
        assert '+hold=%08x:%08x:%d' % (addr, addr + 4, 80 * u['us']) in g.plus, g.plus
        t = mdh_model.targets(g)
        assert t['underrun'] == '==1' and t['holds_fired'] == '==1', t
        lines = expect.tx_items_lines(tl)
        assert lines[k] == 'ABORT' and lines.count('ABORT') == 1
    # a window the engine may not have reached, a hold too short: refused
    raw = cases.load_raw('tx_underrun')
    for change in ({'word': 4}, {'us': 50}):
        bad = json.loads(json.dumps(raw))
        bad['underruns'][0].update(change)
        try:
            sc = cases.expand('tx_underrun', 'minimal', bad)
            expect.tx_expect(sc)
        except cases.CaseError:
            continue
        raise AssertionError('underrun %s not refused' % change)


@test
def tx_line_down_expectation():
    # R5: the loss falls inside the named part of frame k (a bit of it on the
    # line, a bit lost), frame k aborted after those bits, one UNDERRUN with
    # INFO = k, every frame written back, the fault on the right frames
    for name, part in (('tx_down_loa_fcs', 'fcs'), ('tx_down_loa_flag', 'flag'),
                       ('tx_down_clk_fcs', 'fcs'), ('tx_down_clk_flag', 'flag')):
        for config in ('minimal', 'linecard'):
            g = mdh_model.model(name, config)
            ld = g.sc.line_downs[0]
            c, k = ld['chan'], ld['frame']
            f_down, f_up = ld['down']
            tl = g.timelines[c]
            assert [it['kind'] for it in tl.out] == \
                ['frame'] * k + ['abort'] + ['frame'] * (len(tl.ring) - k - 1)
            assert all(it['wb'] for it in tl.out)
            p = bytes(tl.ring[k])
            data = len(hdlc.stuff_bytes(p)[0])
            body = len(hdlc.stuff_bytes(p + hdlc.fcs_octets(p, tl.tx['fcs']))[0])
            lo, hi = (data, body) if part == 'fcs' else (body, body + 8)
            assert lo < len(tl.out[k]['cut_bits']) < hi, (name, config)
            assert tl.out[k]['s'] + len(tl.out[k]['cut_bits']) == tl.cap[f_down]
            assert tl.out[k + 1]['s'] > tl.cap[f_up], (name, config)
            und = [ev[:4] for ev in g.events if ev[0] == expect.EV_UNDERRUN]
            assert und == [(expect.EV_UNDERRUN, 1, c, k)], und
            h = g.sc.tx_hwy[c]
            if ld['kind'] == 'loa':
                assert ['+fp_fault%d=%d:missing' % (h, f) for f in range(f_down - 3, f_down)] \
                    == [x for x in g.plus if x.startswith('+fp_fault')]
            else:
                assert '+clk_stop%d=%d:%d' % (h, f_down, ld['us']) in g.plus
            assert mdh_model.targets(g)['underrun'] == '==1'
    # R6: started, stopped and checked while the line is down, restarted after
    for name in ('tx_down_loa_stop', 'tx_down_clk_stop'):
        for config in ('minimal', 'linecard'):
            g = mdh_model.model(name, config)
            ld = g.sc.line_downs[0]
            tl = g.timelines[ld['chan']]
            assert [it['index'] for it in tl.out] == list(range(len(tl.ring)))
            assert all(it['kind'] == 'frame' for it in tl.out) and len(tl.dry) == 1
            v = [x for x in g.prog if x.startswith('V ') and x.split()[4] != '0001']
            assert v == ['V 6 1 %d 0002 1 200' % ld['chan']], v
            assert sum(1 for x in g.prog if x.startswith('C ')) == len(tl.ring)
            assert not any(ev[0] == expect.EV_UNDERRUN for ev in g.events)
    # placements the model cannot make certain are refused
    for name, change in (('tx_down_loa_fcs', {'pulses': 2}), ('tx_down_clk_fcs', {'us': 60}),
                         ('tx_down_loa_stop', {'pulses': 4}), ('tx_down_loa_fcs', {'at': 'x'}),
                         ('tx_down_loa_fcs', {'frame': 9})):
        bad = cases.load_raw(name)
        bad['line_downs'][0].update(change)
        try:
            mdh_model.model(name, 'minimal', bad)
        except cases.CaseError:
            continue
        raise AssertionError('line-down %s %s not refused' % (name, change))


@test
def tx_line_down_check_catches():
    """The checker fails a cut frame that goes out whole, one that starts a
    request late, a lost UNDERRUN, and a frame sent before the restart."""
    tmp = tempfile.mkdtemp(prefix='mdh_selftest_')
    try:
        for name in ('tx_down_loa_flag', 'tx_down_loa_stop'):
            g = mdh_model.generate(name, 'minimal', tmp)
            lines, streams = emulate(g, tmp)
            assert mdh_check.check(name, tmp, write_decoded=False)[0], name
            c = g.sc.line_downs[0]['chan']
            tl = g.timelines[c]
            keep = list(tl.out)
            if name == 'tx_down_loa_flag':
                k = g.sc.line_downs[0]['frame']
                whole = dict(tl.out[k], kind='frame')
                del whole['cut_bits']
                variants = [keep[:k] + [whole] + keep[k + 1:]]
            else:
                early = dict(tl.out[0], s=tl.out[0]['s'] - 16 * 8, e=tl.out[0]['e'] - 16 * 8)
                variants = [[early] + keep[1:]]
            for out in variants:
                tl.out = out
                bad, _ = expect.synth_tx_lines(g.sc, g.timelines, g.sc.nframes + 16)
                h = g.sc.tx_hwy[c]
                write_hex(os.path.join(tmp, 'out', 'txline_hwy%d.hex' % h), bad[h])
                ok, text = mdh_check.check(name, tmp, write_decoded=False, parts=('tx',))
                assert not ok, (name, out)
            tl.out = keep
            if name == 'tx_down_loa_flag':
                # the frame one request (8 bits) later, the loss at the same bit
                s_k, cut = keep[k]['s'], len(keep[k]['cut_bits'])
                bits = list(streams[c])
                late = bits[:s_k] + list(hdlc.FLAG) + bits[s_k:s_k + cut - 8] + [1] * 8 + \
                    bits[s_k + cut:]
                st = dict(streams)
                st[c] = late
                bad = map_lines(g.sc.tx_map, st, len(lines[h]) // g.sc.S, hwys=[h])
                write_hex(os.path.join(tmp, 'out', 'txline_hwy%d.hex' % h), bad[h])
                ok, text = mdh_check.check(name, tmp, write_decoded=False, parts=('tx',))
                assert not ok and 'placed it' in text[0], text
            write_hex(os.path.join(tmp, 'out', 'txline_hwy%d.hex' % h), lines[h])
            if name == 'tx_down_loa_flag':
                path = os.path.join(tmp, 'out', 'events.txt')
                rows = open(path).read().splitlines(True)
                with open(path, 'w') as fh:
                    fh.write(''.join(r for r in rows if not r.startswith('3 1 %d ' % c)))
                ok, text = mdh_check.check(name, tmp, write_decoded=False, parts=('events',))
                assert not ok and 'UNDERRUN' in text[0], text
            shutil.rmtree(tmp, ignore_errors=True)
    finally:
        shutil.rmtree(tmp, ignore_errors=True)


@test
def tx_abort_at_requests():
    """Aborts at one request near a frame's end (txabort.py): DATA and FCS cut the frame after
    its octets so far, CLOSE allows the cut or the whole frame, after the closing flag the frame
    is whole; each is written back once, in ring order, and the frames behind it follow the
    restart. The checker takes both CLOSE outcomes and fails a CLOSE frame that goes out whole
    and again after the restart."""
    tmp = tempfile.mkdtemp(prefix='mdh_selftest_')
    name = 'tx_abort_frame_end'
    try:
        g = mdh_model.generate(name, 'minimal', tmp)
        lines, streams = emulate(g, tmp)
        assert mdh_check.check(name, tmp, write_decoded=False)[0]
        close = None
        for ab in g.sc.tx_abort_at:
            c, k, m = ab['chan'], ab['frame'], ab['octets']
            tl = g.timelines[c]
            n = len(tl.ring[k]) + tl.tx['fcs'] // 8
            it = tl.out[k]
            assert [x['index'] for x in tl.out] == list(range(len(tl.ring)))
            assert all(x['wb'] for x in tl.out) and len(tl.dry) == 1 + (k + 1 < len(tl.ring))
            assert (it['kind'] == 'frame') == (m == n + 1) and bool(it.get('alt')) == (m == n)
            if it['kind'] == 'abort':
                assert len(it['cut_bits']) == 8 * m + 8 and it['e'] == it['s'] + 8 * m
            if m == n and k + 1 < len(tl.ring):
                close = (c, k)
        assert close, 'no CLOSE abort with frames behind it'
        c, k = close
        tl = g.timelines[c]
        h = g.sc.tx_hwy[c]
        keep = list(tl.out)
        whole = dict(keep[k], kind='frame')
        del whole['cut_bits']
        # the frame again after the restart, the later ones behind it
        shift = tl.nbits(tl.ring[k]) + 8
        again = [dict(whole, s=keep[k + 1]['s'], e=keep[k + 1]['s'] + shift)] + \
            [dict(x, s=x['s'] + shift, e=x['e'] + shift) for x in keep[k + 1:]]
        for out, want in ((keep[:k] + [whole] + keep[k + 1:], True),
                          (keep[:k] + [whole] + again, False)):
            tl.out = out
            bad, _ = expect.synth_tx_lines(g.sc, g.timelines, g.sc.nframes + 16)
            write_hex(os.path.join(tmp, 'out', 'txline_hwy%d.hex' % h), bad[h])
            ok, text = mdh_check.check(name, tmp, write_decoded=False, parts=('tx',))
            assert ok == want, text
        tl.out = keep
    finally:
        shutil.rmtree(tmp, ignore_errors=True)


@test
def tx_clk_stop_expectation():
    # highway 1's clock stops before frame 30: the transmit frame in DATA on each of
    # its channels aborts with one UNDERRUN (its sent number) and is written back; the
    # frames behind it leave after the realignment (frame 32); highway 0 is untouched;
    # a stop near a frame boundary is refused
    for config in ('minimal', 'linecard'):
        g = mdh_model.model('clk_stop_traffic', config)
        kinds = {c: [it['kind'] for it in g.timelines[c].out] for c in (2, 3)}
        assert kinds == {2: ['abort', 'frame', 'frame', 'frame'],
                         3: ['frame', 'abort', 'frame', 'frame']}, kinds
        und = sorted(ev[:4] for ev in g.events if ev[0] == expect.EV_UNDERRUN)
        assert und == [(expect.EV_UNDERRUN, 1, 2, 0), (expect.EV_UNDERRUN, 1, 3, 1)], und
        # posted during the stop (down-lane stream), not after the return
        assert all(int(ev[4]) == 30 for ev in g.events if ev[0] == expect.EV_UNDERRUN)
        for c in (2, 3):
            tl = g.timelines[c]
            assert all(it['wb'] for it in tl.out)
            cut = kinds[c].index('abort')
            assert all(it['s'] >= tl.cap[32] for it in tl.out[cut + 1:])
        assert not any(it['kind'] == 'abort' for c, tl in g.timelines.items()
                       if g.sc.tx_hwy[c] != 1 for it in tl.out)
    bad = cases.load_raw('clk_stop_traffic')
    bad['framer']['clk_stops'][0]['frame'] = 23        # channel 3: a frame ends there
    try:
        expect.tx_expect(cases.expand('clk_stop_traffic', 'minimal', bad))
    except cases.CaseError:
        return
    raise AssertionError('clock stop at a frame boundary not refused')


@test
def enable_toggle_expectation():
    # CTRL.ENABLE cleared for longer than any frame: on receive the frame open at the change
    # ends with ABORT after a prefix of its octets, none opens while disabled, the one open
    # when ENABLE is set again is not delivered; each transmit channel aborts its frame in
    # flight (UNDERRUN with its sent number, written back) and starts none before ENABLE is
    # back; the receive stop during it completes at once; the CTRL writes come first at their
    # pulses; a change near a transmit or receive frame boundary is refused; the check catches
    # a byte other than ones on the line while disabled
    for config in ('minimal', 'linecard'):
        g = mdh_model.model('enable_toggle', config)
        sc = g.sc
        ev, = sc.enable_off
        span = {sp['hwy']: sp['span'] for sp in sc.rx_ff}
        longest = 0.0
        for c, its in sorted(g.intents.items()):
            cap, h = sc.rx_cap[c], sc.rx_hwy[c]
            off, on = (enable.chan_bits_before(sc, sc.rx_map, cap, c, h, b) for b in span[h])
            cut, = [it for it in its if it['start'] < off <= it['end']]
            late, = [it for it in its if it['start'] < on <= it['end']]
            ring = g.rings[c][-1]
            before = [it for it in its if it['end'] < off]
            assert [e['end'] for e in ring[:len(before)]] == [it['end'] for it in before], c
            e = ring[len(before)]
            assert e['status'] >> 17 & 1 and cut['want'][1].startswith(e['data']), c
            assert not any(off + 16 < x['end'] <= on for x in ring), c
            assert late['end'] not in [x['end'] for x in ring], c
            longest = max([longest] + [expect.frame_time(cap, it['end']) -
                                       expect.frame_time(cap, it['start']) for it in its])
        for c, tl in sorted(g.timelines.items()):
            kinds = [it['kind'] for it in tl.out]
            assert kinds.count('abort') == 1 and all(it['wb'] for it in tl.out), (c, kinds)
            k = kinds.index('abort')
            assert [x[:4] for x in g.events if x[0] == expect.EV_UNDERRUN and x[2] == c] == \
                [(expect.EV_UNDERRUN, 1, c, k)], c
            assert sc.tx_not_before[c] == [[k + 1, sc.tx_not_before[c][0][1]]]
            assert all(it['s'] >= sc.tx_not_before[c][0][1] for it in tl.out[k + 1:]), c
            longest = max([longest] + [expect.frame_time(tl.cap, it['e']) -
                                       expect.frame_time(tl.cap, it['s']) for it in tl.out])
        assert ev['f_on'] - ev['f_off'] > longest, longest
        stop, start = sc.cmds
        assert ev['f_off'] < stop['frame'] < ev['f_on'] < start['frame'] and \
            stop['result'] == 0 and stop['done_f'] == stop['frame']
        assert all(ev['f_off'] < f < ev['f_on'] for f, _, _ in sc.changes)
        for f, val in ((ev['f_off'], 2), (ev['f_on'], 3)):
            i = g.prog.index('F 0 %d' % f)
            assert g.prog[i + 1] == 'W 0000c %08x' % val, g.prog[i:i + 3]
    raw = cases.load_raw('enable_toggle')
    sc = cases.expand('enable_toggle', 'minimal', raw)
    tl = expect.tx_expect(sc)[0][0]
    f = expect.frame_at(tl.cap, tl.out[1]['s'])         # channel 0: a frame starts there
    bad = cases.load_raw('enable_toggle')
    bad['enable_off'][0]['frame'] = f
    try:
        expect.tx_expect(cases.expand('enable_toggle', 'minimal', bad))
    except cases.CaseError as e:
        assert 'CTRL.ENABLE cleared near' in str(e), e
    else:
        raise AssertionError('ENABLE cleared at a transmit frame start not refused')
    g = mdh_model.model('enable_toggle', 'minimal')
    sc = g.sc
    c = 2
    (a, _), _ = sc.enable_off[0]['bands'][sc.rx_hwy[c]]
    intents = {c: [dict(g.intents[c][0], end=enable.chan_bits_before(
        sc, sc.rx_map, sc.rx_cap[c], c, sc.rx_hwy[c], a))]}
    try:
        enable.check_rx(sc, intents, {})
    except cases.CaseError as e:
        assert 'where CTRL.ENABLE is cleared' in str(e), e
    else:
        raise AssertionError('a receive frame ending at the change not refused')
    tmp = tempfile.mkdtemp(prefix='mdh_selftest_')
    try:
        g = mdh_model.generate('enable_toggle', 'minimal', tmp)
        emulate(g, tmp)
        ok, text = mdh_check.check('enable_toggle', tmp)
        assert ok, text
        h, spans = sorted(g.sc.tx_ones.items())[0]
        path = os.path.join(tmp, 'out', 'txline_hwy%d.hex' % h)
        line = read_hex(path)
        line[(spans[0][0] + spans[0][1]) // 2] = 0x7E
        write_hex(path, line)
        ok, text = mdh_check.check('enable_toggle', tmp, write_decoded=False, parts=('tx',))
        assert not ok and 'while CTRL.ENABLE = 0' in text[0], text
    finally:
        shutil.rmtree(tmp, ignore_errors=True)


@test
def clk_stop_first_word_expectation():
    # highway 1's clock stops before its first receive word: frame pulses after it carry
    # the stop, the framer gets the bit, CLK_LOSS 1 then 0 and an optional LOA(1) before
    # the first alignment's LOA(0) only; receive commands on highway 0's pulses land at
    # the channel's frame 0 and their events follow the setup's; the transmit plans stop
    # and abort, with every frame sent after the restart
    for config in ('minimal', 'linecard'):
        g = mdh_model.model('clk_stop_first_word', config)
        sc = g.sc
        st = [x for x in sc.clk_stops if x['hwy'] == 1]
        assert len(st) == 1 and st[0]['frame'] == 0 and st[0]['bit'], st
        assert cases.pulse_us(sc, 1, 0) == sc.phase_ns[1] / 1000.0
        assert cases.pulse_us(sc, 1, 1) == sc.phase_ns[1] / 1000.0 + 125.0 + st[0]['us']
        assert '+clk_stop1=0:%d:%d' % (st[0]['us'], st[0]['bit']) in g.plus
        loa = [ev[3] for ev in sorted(g.events, key=lambda e: e[4])
               if ev[0] == expect.EV_LOA and ev[2] == 1]
        clk = [ev[3] for ev in sorted(g.events, key=lambda e: e[4])
               if ev[0] == expect.EV_CLK_LOSS and ev[2] == 1]
        assert loa == [(1, None), 0] and clk == [1, 0], (loa, clk)
        on = [cmd for cmd in sc.cmds if 'on' in cmd]
        assert on and all(cmd['frame'] == 0 and cmd['ev_t'] > 0.5 for cmd in on)
        ops = sorted(ev[3] for ev in g.events if ev[0] == expect.EV_CMD_DONE and ev[1] == 1
                     and ev[2] in (2, 3))
        assert ops.count(expect.OPS['stop']) == 1 and ops.count(expect.OPS['abort']) == 1
        for c in (2, 3):
            tl = g.timelines[c]
            assert [it['kind'] for it in tl.out] == ['frame'] * len(tl.ring)
            assert all(it['s'] >= tl.cap[4] for it in tl.out)
    bad = cases.load_raw('clk_stop_first_word')
    bad['cmds'][0]['on']['frame'] = 40                  # after the clock is back
    try:
        mdh_model.model('clk_stop_first_word', 'minimal', bad)
    except cases.CaseError:
        pass
    else:
        raise AssertionError('a command on another highway outside the stop not refused')
    bad = cases.load_raw('clk_stop_first_word')
    for ld in bad['line_downs']:
        ld['bit'] = 2                                   # the lane may not leave reset
    try:
        mdh_model.model('clk_stop_first_word', 'minimal', bad)
    except cases.CaseError:
        return
    raise AssertionError('a clock stop before the lane leaves reset not refused')


@test
def loa_drop_counted():
    # loss accounting with highway events a pending flag may drop: an LOA(1) missing
    # from the queue passes only if OVERFLOW or EQ_LOST counts it
    tmp = tempfile.mkdtemp(prefix='mdh_selftest_')
    try:
        g = mdh_model.generate('loa_collapse', 'minimal', tmp)
        emulate(g, tmp)
        ok, text = mdh_check.check('loa_collapse', tmp)
        assert ok, text
        path = os.path.join(tmp, 'out', 'events.txt')
        keep = open(path).read().splitlines(True)
        drop = next(i for i, x in enumerate(keep) if x.split()[:4] == ['8', '0', '1', '0001'])
        lines = keep[:drop] + keep[drop + 1:]
        with open(path, 'w') as fh:
            fh.write(''.join(lines))
        ok, _ = mdh_check.check('loa_collapse', tmp, write_decoded=False)
        assert not ok, 'an LOA dropped and not counted passed'
        with open(path, 'w') as fh:
            fh.write(''.join(lines + ['11 0 0 0001\n']))
        ok, text = mdh_check.check('loa_collapse', tmp, write_decoded=False)
        assert ok, text
    finally:
        shutil.rmtree(tmp, ignore_errors=True)


@test
def hw_reset_prefix_before_and_exact_after():
    # rst_ni in mid-traffic: the receive ring at the reset and the transmit line
    # before it are prefixes (at least the frames well before the reset), everything
    # after the restart is exact, and the queue holds only the restart's events
    tmp = tempfile.mkdtemp(prefix='mdh_selftest_')
    try:
        g = mdh_model.generate('reset_pulse', 'minimal', tmp)
        sc = g.sc
        assert all(len(ep) == 2 for ep in g.rings.values())
        assert min(ev[4] for ev in g.events) > max(sc.rst_frame.values()) + 1
        emulate(g, tmp)
        assert mdh_check.check(sc.name, tmp)[0]
        info = json.load(open(os.path.join(tmp, 'expect', 'check.json')))
        out = os.path.join(tmp, 'out')
        c = max(g.rings, key=lambda k: info['hw_reset']['pre_rx_min'][str(k)])
        least = info['hw_reset']['pre_rx_min'][str(c)]
        assert least >= 2
        path = os.path.join(out, 'pre_rx_ch%d.txt' % c)
        keep = open(path).read().splitlines(True)
        for n, ok in ((least, True), (least - 1, False)):
            open(path, 'w').write(''.join(keep[:n]))
            assert mdh_check.check(sc.name, tmp, write_decoded=False, parts=('rx',))[0] == ok, n
        p = keep[0].split()
        open(path, 'w').write('%s %s %s%02x\n' % (p[0], p[1], p[2][:-2], int(p[2][-2:], 16) ^ 1)
                              + ''.join(keep[1:]))
        assert not mdh_check.check(sc.name, tmp, write_decoded=False, parts=('rx',))[0]
        open(path, 'w').write(''.join(keep))
        # a frame's bit flipped after the restart
        lines, streams = emulate(g, tmp)
        c, tl = sorted(g.timelines.items())[0]
        it = [x for x in tl.out if x['epoch'] == 1][0]
        bits = list(streams[c])
        bits[(it['s'] + it['e']) // 2] ^= 1
        h = sc.tx_hwy[c]
        st = dict(streams)
        st[c] = bits
        bad = map_lines(sc.tx_map, st, len(lines[h]) // sc.S, hwys=[h])
        write_hex(os.path.join(out, 'txline_hwy%d.hex' % h), bad[h])
        assert not mdh_check.check(sc.name, tmp, write_decoded=False, parts=('tx',))[0]
    finally:
        shutil.rmtree(tmp, ignore_errors=True)


@test
def tx_decoder_flags_and_errors():
    w = hdlc.LineWriter()
    w.ones(20)
    w.flags(2)
    w.frame_body(b'one', 16)
    w.flags(1)
    w.frame_body(b'two', 16)                   # one shared flag: MIN_FLAGS 2 violated
    w.flags(1)
    w.ones(10)
    w.flags(2)
    w.frame_body(b'three', 16, bad_fcs=True)
    w.flags(1)
    w.ones(10)
    got = mdh_check.tx_decode(w.bits, 16, 2)
    assert got[0] == b'one'.hex() and got[1] == b'two'.hex()
    assert got[2].startswith('ERROR') and 'MIN_FLAGS' in got[2]
    assert got[3].startswith('ERROR') and 'bad FCS' in got[3]
    assert mdh_check.tx_decode(w.bits[:len(w.bits) - 40], 16, 1)[-1] != 'ABORT'


@test
def events_alternatives_with_holes():
    """Alternative and optional INFOs together with bus-error bounds and event holes: a hole
    stands for a missing event that is not optional, never for an optional one."""
    exp = [(1, 0, 0, 0), (1, 0, 0, (1, None)), (1, 0, 0, 2), (6, 0, 0, (2, 0x12)),
           (6, 0, 0, 4)]
    fd = [(1, 0, 0, v) for v in (0, 1, 2)]
    cd = [(6, 0, 0, 0x12), (6, 0, 0, 4)]
    for got, holes, bounds, ok in (
            (fd + cd, 0, {}, True), (fd[::2] + cd, 0, {}, True), (fd[::2] + cd, 1, {}, False),
            (fd[:2] + cd, 1, {}, True), (fd[:2] + cd, 0, {}, False),
            (fd + cd[1:], 1, {}, True), (fd + cd[1:], 0, {}, False),
            (fd + [(6, 0, 0, 0x22)] + cd[1:], 0, {}, False),
            (fd[:1] + cd, 0, {(1, 0, 0): (1, 2, 3)}, True),
            (fd[:2] + cd, 0, {(1, 0, 0): (1, 2, 3)}, True),
            (fd[::2] + cd, 0, {(1, 0, 0): (1, 2, 3)}, False),
            (cd, 1, {(1, 0, 0): (1, 2, 3)}, True), (cd, 0, {(1, 0, 0): (1, 2, 3)}, False)):
        fails = []
        mdh_check.compare_events(exp, got, set(), fails, bounds=bounds, holes=holes)
        assert (not fails) == ok, (got, holes, bounds, fails)
    # without bounds no event may be missing but the optional one
    for got, ok in ((fd + cd, True), (fd[::2] + cd, True), (fd[:2] + cd, False)):
        fails = []
        mdh_check.compare_events(exp, got, set(), fails, cmd_order=True)
        assert (not fails) == ok, (got, fails)


@test
def loss_accounting_checks():
    """Where the timing decides the losses: a ring is the offered frames in order with some
    left out, each exact or cut by OVERRUN after whole words; a transmit line every frame, each
    exact or aborted; every LOST and UNDERRUN written or counted in OVERFLOW and EQ_LOST."""
    data = [bytes(range(k, k + n)) for k, n in ((0, 5), (10, 9), (20, 7))]
    exp = [{'index': i, 'status': len(d), 'data': d, 'loose': None} for i, d in enumerate(data)]

    def got(*items):
        return [{'index': i, 'status': st, 'data': d, 'loose': None}
                for i, (st, d) in enumerate(items)]
    cut = 0x40100000
    for ring, n, ok in (
            (got((5, data[0]), (7, data[2])), 2, True),
            (got((cut | 4, data[1][:4]), (7, data[2])), 2, True),
            (got((cut, b''),), 1, True),
            (got((cut | 1 << 19, b''),), 1, True),                 # LEN_VIOL: none stored
            (got((cut | 1 << 19 | 4, data[1][:4]),), 1, False),    # four stored
            (got((7, data[2]), (5, data[0])), 2, False),            # out of order
            (got((cut | 5, data[1][:5]),), 1, False),               # not whole words
            (got((9, data[1][:8] + b'\0'),), 1, False),             # changed octet
            (got((0x00010009, data[1]),), 1, False)):               # another status bit
        fails = []
        assert mdh_check.compare_rx_lossy(0, exp, ring, fails) == n
        assert (not fails) == ok, (ring, fails)
    for line, aborts, ok in ((['aa', 'bb'], [], True), (['ABORT', 'bb'], [0], True),
                             (['aa'], [], False), (['aa', 'ABORT', 'cc'], [1], False),
                             (['aa', 'bc'], [], False)):
        fails = []
        assert mdh_check.compare_tx_lossy(1, ['aa', 'bb'], line, fails) == aborts
        assert (not fails) == ok, (line, fails)
    tmp = tempfile.mkdtemp(prefix='mdh_selftest_')
    try:
        lost, under, ovf = (4, 0, 0, 0), (3, 1, 1, 0), (11, 0, 0, 1)
        for evs, eq_lost, ok in (([lost, under, ovf], 1, True), ([lost, under], 2, True),
                                 ([lost, lost, lost, under], 0, True),
                                 ([lost, under, ovf], 0, False), ([lost, under], 1, False),
                                 ([lost, (3, 1, 1, 5), ovf], 1, False),
                                 ([lost] * 4 + [under], 0, False)):
            fails = []
            mdh_check.check_accounting({0: 3}, {1: [0]}, evs, {'eq_lost': eq_lost}, tmp, fails)
            assert (not fails) == ok, (evs, eq_lost, fails)
    finally:
        shutil.rmtree(tmp, ignore_errors=True)


@test
def bus_error_bounds():
    """What the check accepts for a channel that got ERR, worked out from the documents:
    a status ERR keeps the ring at the frames before it and no FRAME_DONE for it; a data ERR
    leaves the frames that ended long before it certain; a write-back ERR fixes the write-backs;
    an event ERR is one hole of any event, never two."""
    g = mdh_model.model('bus_err_status', 'minimal')
    sc = g.sc
    assert sc.rx_bounds[0] == (2, 2) and sc.tx_wb_bounds[2] == (1, 1)
    assert [e[3] for e in g.events if e[0] == expect.EV_BUS_ERR and e[2] in (0, 1, 2)] == \
        [2, 2, 2]
    fd = [b for b in sc.ev_bounds if b[:3] == [expect.EV_FRAME_DONE, 0, 0]][0]
    assert fd[4] == 2 and fd[5] == 'rx', fd
    b = sc.tx_bounds[2]
    assert b['lo'] == 2 and b['hi'] == 5 and not b['abort_need']
    exp = [(1, 0, 0, 0), (1, 0, 0, 1), (5, 0, 0, 2), (6, 0, 0, 1)]
    bounds = {(1, 0, 0): (1, 2, 2)}
    for got, holes, ok in ((exp, 0, True), (exp[1:], 0, False), (exp[1:], 1, True),
                           (exp[:1] + exp[2:], 0, True), (exp[2:], 1, True),
                           (exp[2:], 0, False), (exp + exp[:1], 0, False),
                           (exp[:3], 2, False), ([exp[1], exp[0]] + exp[2:], 0, False)):
        fails = []
        mdh_check.compare_events(exp, got, set(), fails, bounds=bounds, holes=holes)
        assert (not fails) == ok, (got, holes, fails)
    # the ring showed no frame: neither FRAME_DONE may come, not even as a hole's neighbour
    for got, holes, ok in ((exp[2:], 0, True), (exp[1:], 0, False), (exp[1:], 1, False)):
        fails = []
        mdh_check.compare_events(exp, got, set(), fails, bounds={(1, 0, 0): (0, 0, 2)},
                                     holes=holes)
        assert (not fails) == ok, (got, holes, fails)
    # a frame too many, one too few, the erring frame itself
    e = [{'index': i, 'status': 4, 'data': bytes(4), 'loose': None} for i in range(4)]
    for n, ok in ((2, True), (3, True), (1, False), (4, False)):
        fails = []
        mdh_check.compare_rx_bounded(0, e[:3], e[:n], (2, 3), fails)
        assert (not fails) == ok, (n, fails)
    bound = {'lo': 1, 'hi': 2, 'abort_at': [1], 'abort_need': []}
    for got, ok in ((['aa'], True), (['aa', 'ABORT'], True), (['aa', 'bb'], True),
                    (['aa', 'bb', 'ABORT'], False), ([], False), (['ab'], False)):
        fails = []
        mdh_check.compare_tx_bounded(0, ['aa', 'bb'], got, bound, fails)
        assert (not fails) == ok, (got, fails)


@test
def fenced_holes():
    """A receive FRAME_DONE fenced on a status write that failed or was cancelled is a
    hole: certain for the failing status write, possible where the documents leave open
    whether it was queued; an event ERR rule on such a slot never fires. A transmit
    write-back that fails posts no FRAME_DONE, so it leaves no hole."""
    g = mdh_model.model('bus_err_status', 'minimal')
    fence = {(f['dir'], f['chan']): (f['queued'], f['written'], f['link']) for f in g.sc.ev_fence}
    assert fence == {(0, 0): ([3, 3], [2, 2], 'rx'), (0, 1): ([2, 2], [1, 1], None)}, fence
    info = {'ev_fence': g.sc.ev_fence}
    assert mdh_check.fence_holes(info, {0: 2}, {2: 1}) == (2, 2)
    data = {'ev_fence': [{'dir': 0, 'chan': 0, 'link': 'rx', 'queued': [3, 4],
                          'written': [1, 3]}]}
    assert mdh_check.fence_holes(data, {0: 1}, {}) == (2, 3)
    assert mdh_check.fence_holes(data, {0: 3}, {}) == (0, 1)
    assert mdh_check.fence_holes(data, {}, {}) == (0, 3)
    exp = [(1, 0, 0, 0), (1, 0, 0, 1), (5, 0, 0, 2)]
    bounds = {(1, 0, 0): (2, 2, 2)}
    for got, holes, fenced, ok in ((exp, 1, (1, 1), True), (exp, 0, (1, 1), False),
                                   (exp[:1] + exp[2:], 2, (1, 1), True),
                                   (exp[:1] + exp[2:], 1, (1, 1), False),
                                   (exp, 0, (0, 1), True), (exp, 1, (0, 1), True),
                                   (exp, 2, (0, 1), False)):
        fails = []
        mdh_check.compare_events(exp, got, set(), fails, bounds=bounds, holes=holes,
                                 fenced=fenced)
        assert (not fails) == ok, (got, holes, fenced, fails)
    info = {'event_holes': 3, 'bus_error_count': 3}
    good = {'eq_prod_gap': 2, 'ev_err_slots': 3, 'bus_errors': 6, 'eq_lost': 5,
            'irq_bus_err': 1}
    for change, ok in (({}, True), ({'eq_prod_gap': 3, 'ev_err_slots': 2, 'bus_errors': 5},
                                    True),
                       ({'eq_prod_gap': 1, 'eq_lost': 4}, False), ({'bus_errors': 7}, False),
                       ({'ev_err_slots': 2, 'bus_errors': 5, 'eq_lost': 4}, True),
                       ({'ev_err_slots': 0, 'bus_errors': 3, 'eq_lost': 2}, False),
                       ({'ev_err_slots': 4, 'bus_errors': 7, 'eq_lost': 6}, False),
                       ({'eq_lost': 4}, False), ({'irq_bus_err': 0}, False)):
        fails = []
        mdh_check.check_fence_figures(info, dict(good, **change), (2, 3), fails)
        assert (not fails) == ok, (change, fails)


@test
def event_queue_model():
    evs = [(1, 0, 0, i, 10.0 + 2 * i) for i in range(20)]
    q = hostprog.EventQueueModel(16, evs)
    assert q.line('R EQ_PROD ? 0000ffff', 60.0).endswith('00000010 0000ffff')
    assert q.line('R EQ_LOST ?', 60.0).split()[2] == '00000004'
    assert int(q.line('R IRQ_STATUS ? 00000007', 60.0).split()[2], 16) & 2
    q.line('W EQ_CONS prod', 60.0)
    assert q.prod == 17 and q.lost == 0


@test
def host_ring_tx_given_default():
    # a host ring without tx_given gives the whole transmit ring at the setup and the
    # host service the rest, as tx_given = ring does
    raw = cases.load_raw('tx_thresh_unit1')
    assert raw['host']['tx_given'] == raw['host']['ring']
    del raw['host']['tx_given']
    g = mdh_model.model('tx_thresh_unit1', 'minimal', raw)
    ref = mdh_model.model('tx_thresh_unit1', 'minimal')
    assert g.sc.tx_given == g.sc.ring
    assert any(d == 't' for d, _, _, _, _ in g.layout['feed'])
    assert g.layout['feed'] == ref.layout['feed'] and g.prog == ref.prog
    check_program(g)


# --- cases ---------------------------------------------------------------------------

def emulate(g, rundir, extra_frames=16):
    """An ideal device: out/ as the model expects it."""
    sc = g.sc
    out = os.path.join(rundir, 'out')
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, 'rearm_rx.txt'), 'w') as fr:
        for c, epochs in g.rings.items():
            lap = sc.rx_lap.get(c, 0)
            for e in epochs[-1][:lap]:
                fr.write('%d %d %08x %s\n' % (c, e['index'], e['status'], e['data'].hex()))
            with open(os.path.join(out, 'rx_ch%d.txt' % c), 'w') as fh:
                for e in epochs[-1][lap:]:
                    fh.write('%d %08x %s\n' % (e['index'], e['status'], e['data'].hex()))
    holes = set(sc.event_error_entries)
    # FRAME_DONEs fenced on failed writes, as many as the rings written here leave certain:
    # slots with no write (an event ERR rule on one never fires)
    fenced = [(f['t'] - 0.001, None) for f in sc.ev_fence
              for _ in range(max(0, f['queued'][0] - f['written'][1]))]
    gap = err = 0
    with open(os.path.join(out, 'events.txt'), 'w') as fh:
        k = 0
        slots = [(ev[4], ev) for ev in g.events] + fenced
        for _, ev in sorted(slots, key=lambda x: x[0]):       # posted in time order
            info = None if ev is None else expect.info_first(ev[3])
            if ev is not None and info is None:
                continue
            if ev is None or k in holes:
                fh.write('# entry %d not written\n' % k)
                gap += ev is None
                err += ev is not None
            else:
                fh.write('%d %d %d %04x\n' % (ev[0], ev[1], ev[2], info))
            k += 1
    lines, streams = expect.synth_tx_lines(sc, g.timelines, sc.nframes + extra_frames)
    for h, spans in sc.tx_ones.items():
        for a, b in spans:
            lines[h][a:b] = b'\xff' * (b - a)      # CTRL.ENABLE = 0: all ones on the line
    for h in range(sc.H):
        write_hex(os.path.join(out, 'txline_hwy%d.hex' % h), lines[h])
    with open(os.path.join(out, 'figures.txt'), 'w') as fh:
        fh.write('busy_pct 20\noverrun 0\nunderrun %d\nlost 0\ntx_ufl 0\ntb_errors 0\n'
                 % sum(1 for ev in g.events if ev[0] == expect.EV_UNDERRUN))
        fh.write('holds_fired %d\n' % len(sc.underruns))
        fh.write('rearms %d\n' % (sum(len(tl.tx['rearm_frames']) for tl in g.timelines.values())
                                  + sum(sc.rx_lap.values())))
        fh.write(''.join('%s %d\n' % kv for kv in sorted(hostmem.ideal_figures(g).items())))
        fh.write('bus_errors %d\nev_err_slots %d\neq_prod_gap %d\neq_lost %d\nirq_bus_err %d\n'
                 % (len(sc.bus_errors) + err, err, gap, err + gap, bool(err + gap)))
        if sc.hw_reset:
            fh.write('rst_assert_ns %.1f\nrst_release_ns %.1f\n'
                     % (1000 * sc.rst_assert_us, 1000 * sc.rst_release_us))
        if sc.window_us:
            fh.write('window_open_ns %.1f\nwindow_close_ns %.1f\n'
                     % tuple(1000 * t for t in sc.window_us))
    # frame pulses and status writes: every status 10 us after its closing flag
    bit = 125000.0 / (8 * sc.S)
    for h in range(sc.H):
        with open(os.path.join(out, 'fp_hwy%d.txt' % h), 'w') as fh:
            fh.write('# frame pulse times, bit period %.3f ns\n' % bit)
            for f in range(sc.nframes + extra_frames):
                fh.write('%d %.1f\n' % (f, 1000 * cases.pulse_us(sc, h, f)))
    rows = []
    pre_rx = {}
    for c, epochs in g.rings.items():
        h = sc.rx_hwy[c]
        for n, es in enumerate(epochs):
            for e in es:
                f, p = expect.line_position(sc, c, e['end'])
                t = 1000 * cases.pulse_us(sc, h, f) + p * bit + 10000.0
                if sc.hw_reset and n == len(epochs) - 2:
                    # before the reset, returned only if written before it
                    if t >= 1000 * sc.rst_assert_us:
                        continue
                    pre_rx.setdefault(c, []).append(e)
                rows.append((t, c, e['index'], e['status']))
    if sc.hw_reset:
        for c in g.rings:
            with open(os.path.join(out, 'pre_rx_ch%d.txt' % c), 'w') as fh:
                for e in pre_rx.get(c, []):
                    fh.write('%d %08x %s\n' % (e['index'], e['status'], e['data'].hex()))
    with open(os.path.join(out, 'status_wr.txt'), 'w') as fh:
        for t, c, i, w in sorted(rows):
            fh.write('%.1f r %d %d %08x\n' % (t, c, i, w))
        # transmit write-backs: byte 3 of word 1, OWN = 0
        for c, tl in sorted(g.timelines.items()):
            for it in tl.out:
                if it['wb']:
                    fh.write('%.1f t %d %d %08x\n' % (it['e'], c, it['index'],
                                                       len(it['payload'])))
    return lines, streams


def check_intents(g):
    """The independent decoder recovers every frame the line carries."""
    sc = g.sc
    streams = demap(sc.rx_map, g.rx_line)
    for c, its in g.intents.items():
        want = [it['want'] for it in its if it['want'] is not None]
        got = [(f.kind, f.octets, f.tail_n) for f in hdlc.decode_fast(streams.get(c, b''))]
        assert got == want, 'channel %d: line decodes to %d frames, %d intended' % (
            c, len(got), len(want))


def check_program(g):
    """Parse prog.txt back: formats, windows, memory image, map, pools."""
    sc = g.sc
    S, H, C = sc.S, sc.H, sc.C
    mem = {}
    rx_shadow = {}
    tx_shadow = {}
    cfg = {}
    swaps = 0
    setup = True
    versions = {'rx': {}, 'tx': {}}
    cur_f = {}
    tx_seen = {}
    rearm_ok = set()
    for (c, d), (ring, log2) in g.layout['rings'].items():
        rearm_ok.update(ring + 8 * i for i in range(1 << log2))
    for line in g.prog:
        if line.startswith('#'):
            continue
        p = line.split()
        op = p[0]
        assert op in ('W', 'WE', 'R', 'M', 'F', 'T', 'Q', 'E', 'C', 'V', 'P', 'X', 'A', 'K', 'G',
                      'U', 'L'), line
        if op == 'M':
            a, v = int(p[1], 16), int(p[2], 16)
            assert a % 4 == 0 and a < hostprog.MEM_LIMIT, line
            mem[a] = v
        elif op == 'A':
            # a re-arm: an entry of a ring, a buffer given (its frame preloaded), OWN
            a, w0, w1 = int(p[1], 16), int(p[2], 16), int(p[3], 16)
            assert w1 >> 31 and a in rearm_ok and w0 >= hostprog.MEM_BASE, line
        elif op in ('WE', 'P', 'X', 'K', 'G', 'U', 'L'):
            continue               # refused writes, polls, rst_ni, memory owner, reads, window
        elif op in ('W', 'R'):
            a, v = int(p[1], 16), int(p[2], 16)
            assert a < 1 << 20 and a % 4 == 0, line
            if 0x10000 <= a < 0x18000:
                win = (a - 0x10000) // 0x2000
                idx = ((a - 0x10000) % 0x2000) // 4
                assert idx < H * S and win in (0, 2), line
                if op == 'W':
                    (rx_shadow if win == 0 else tx_shadow)[idx] = v
            elif 0x40000 <= a < 0x48000:
                assert (a - 0x40000) // 32 < C, line
                cfg[a] = v
            elif op == 'W':
                assert a <= 0x54, line              # up to BUS_TIMEOUT
                if a == hostprog.REG['CMD']:
                    assert 1 <= v & 7 <= 5 and (v >> 16) < C and not v & ~0x3FF01FF, line
                if a == hostprog.REG['MAP_SWAP']:
                    assert not v & ~((1 << H) - 1 | ((1 << H) - 1) << 16), line
                    for d, shadow in (('rx', rx_shadow), ('tx', tx_shadow)):
                        for h in range(H):
                            if v >> (h + 16 * (d == 'tx')) & 1:
                                f = cur_f.get(h, -1) + 1 if not setup else 0
                                tab = tuple(((e & 0x3FF), (e >> 16) & 0xFF)
                                            if e >> 31 and (e >> 16) & 0xFF else None
                                            for e in (shadow.get(h * S + s, 0)
                                                      for s in range(S)))
                                versions[d].setdefault(h, []).append((f, tab))
                    swaps += 1
        elif op == 'F':
            setup = False
            cur_f[int(p[1])] = int(p[2])
            # transmit rings as preloaded before the first timed action
            if not tx_seen:
                tx_seen = dict(mem)
    # every command written has its CMD_DONE expected, in order (after a hardware
    # reset: the commands since, the queue holds only their events)
    cmds = {}
    after = [i for i, line in enumerate(g.prog) if line.startswith('X ')]
    for line in g.prog[after[-1]:] if after else g.prog:
        p = line.split()
        if p[0] == 'W' and int(p[1], 16) == hostprog.REG['CMD']:
            v = int(p[2], 16)
            cmds.setdefault(((v >> 8) & 1, v >> 16), []).append(v & 7)
    done = {}
    for ev in sorted(g.events, key=lambda e: e[4]):
        if ev[0] == expect.EV_CMD_DONE:
            done.setdefault((ev[1], ev[2]), []).append(expect.info_first(ev[3]) & 7)
    assert cmds == done, 'commands written and CMD_DONE expected differ'
    # error addresses hit the intended descriptor or buffer word, or event entry
    plus_err = [int(x.split('=')[1], 16) for x in g.plus if x.startswith('+err_addr=')]
    plus_rule = [x for x in g.plus if x.startswith('+err_rule=')]
    assert len(plus_err) == sum(1 for b in sc.bus_errors if not b['rule'])
    assert len(plus_rule) == len(sc.bus_errors) - len(plus_err) + len(sc.event_error_entries)
    # map versions match the scenario (which leaves out a tx_spread channel's other highways)
    spread = sc.tx_spread and (sc.tx_spread['chan'], sc.chans[sc.tx_spread['chan']]['hwy'])
    for d, tl in (('rx', sc.rx_map), ('tx', sc.tx_map)):
        for h, vers in versions[d].items():
            for f, tab in vers:
                if d == 'tx' and spread and h != spread[1]:
                    tab = tuple(None if e and e[0] == spread[0] else e for e in tab)
                assert tl.table(h, f) == tab, '%s map of highway %d at frame %d' % (d, h, f)
    # transmit frames in host memory (the ring, then the descriptors the host service
    # gives, numbered on from the ring's) equal the expected frame list
    mem0 = tx_seen or mem
    feed = {}
    for d, c, n, w0, w1 in g.layout['feed']:
        feed.setdefault((d, c), []).append((n, w0, w1))
    for c, tl in g.timelines.items():
        ring, log2 = g.layout['rings'][(c, 'tx')]
        descs = []
        for i in range(1 << log2):
            a, w1 = mem0.get(ring + 8 * i, 0), mem0.get(ring + 8 * i + 4, 0)
            if not w1 >> 31:
                break
            descs.append((a, w1))
        more = feed.get(('t', c), [])
        assert [n for n, _, _ in more] == list(range(len(descs), len(descs) + len(more)))
        frames = []
        for a, w1 in descs + [(w0, w1) for _, w0, w1 in more]:
            n = w1 & 0x3FFF
            data = b''.join(mem0.get(a + 4 * k, 0).to_bytes(4, 'little')
                            for k in range((n + 3) // 4))[:n]
            frames.append(data)
        assert frames == [bytes(x) for x in tl.tx['frames']], 'tx ring of channel %d' % c
        base = 0x40000 + 32 * c
        txc = cfg[base + 0x10]
        assert (txc & 1) == (tl.tx['fcs'] == 32) and (txc >> 4) & 0xF == tl.tx['min_flags']
    # receive rings: enough owned descriptors, each large enough
    for c, epochs in g.rings.items():
        ring, log2 = g.layout['rings'][(c, 'rx')]
        assert cfg[0x40000 + 32 * c + 8] == ring and cfg[0x40000 + 32 * c + 12] == log2
        owned = [i for i in range(1 << log2) if mem.get(ring + 8 * i + 4, 0) >> 31]
        # with re-armed descriptors each one carries two frames
        more = feed.get(('r', c), [])
        assert [n for n, _, _ in more] == list(range(len(owned), len(owned) + len(more)))
        assert (len(owned) + len(more)) * (2 if c in sc.rx_lap else 1) >= len(epochs[-1]), \
            'rx ring of channel %d' % c
    # pools: disjoint regions inside the pool, sizing rule unless the case says
    for d, off in (('rx', 4), ('tx', 0x14)):
        regions = sorted((v & 0x3FF, (v >> 10) & 0x7FF) for a, v in cfg.items()
                         if (a - 0x40000) % 32 == off)
        end = 0
        for base, units in regions:
            assert base >= end and units >= 1, '%s pool regions overlap' % d
            end = base + units
        assert end <= sc.units_total
    plus = dict(x.split('=', 1) for x in g.plus)
    assert plus['+eq_base'] == '%08x' % g.layout['eq_base']


def planted_errors(g, rundir, lines, streams):
    """A flipped line bit, a changed receive octet, a lost event: each caught."""
    sc = g.sc
    out = os.path.join(rundir, 'out')
    done = 0
    for c, tl in sorted(g.timelines.items()):
        frames = [it for it in tl.out if it['kind'] == 'frame']
        if not frames:
            continue
        it = frames[0]
        bits = list(streams[c])
        k = (it['s'] + it['e']) // 2
        bits[k] ^= 1
        st = dict(streams)
        st[c] = bits
        h = sc.tx_hwy[c]
        bad = map_lines(sc.tx_map, st, len(lines[0]) // sc.S, hwys=[h])
        write_hex(os.path.join(out, 'txline_hwy%d.hex' % h), bad[h])
        ok, text = mdh_check.check(sc.name, rundir, write_decoded=False, parts=('tx',))
        assert not ok, 'flipped transmit bit not caught'
        write_hex(os.path.join(out, 'txline_hwy%d.hex' % h), lines[h])
        done += 1
        break
    for c, epochs in sorted(g.rings.items()):
        if epochs[-1] and epochs[-1][0]['data']:
            path = os.path.join(out, 'rx_ch%d.txt' % c)
            keep = open(path).read()
            e = epochs[-1][0]
            d = bytearray(e['data'])
            d[len(d) // 2] ^= 0x10
            with open(path, 'w') as fh:
                fh.write('%d %08x %s\n' % (e['index'], e['status'], bytes(d).hex()))
                fh.write(''.join(keep.splitlines(True)[1:]))
            ok, _ = mdh_check.check(sc.name, rundir, write_decoded=False, parts=('rx',))
            assert not ok, 'changed receive octet not caught'
            with open(path, 'w') as fh:
                fh.write(keep)
            done += 1
            break
    if sc.events_mode != 'off' and g.events:
        path = os.path.join(out, 'events.txt')
        keep = open(path).read()
        lines = keep.splitlines(True)
        with open(path, 'w') as fh:
            # with holes in the queue a missing event may pass for a hole; one too many may not
            fh.write(''.join(lines[:1] + lines if sc.event_error_entries or sc.ev_fence
                             else lines[1:]))
        ok, _ = mdh_check.check(sc.name, rundir, write_decoded=False, parts=('events',))
        assert not ok, 'missing or extra event not caught'
        with open(path, 'w') as fh:
            fh.write(keep)
        done += 1
    return done


def case_test(args):
    name, config = args
    t0 = time.time()
    tmp = tempfile.mkdtemp(prefix='mdh_selftest_')
    try:
        g = mdh_model.generate(name, config, tmp)
        check_intents(g)
        check_program(g)
        # the written stim decodes like the in-memory line
        if not g.sc.loopback:
            for h in range(g.sc.H):
                assert read_hex(os.path.join(tmp, 'stim', 'hwy%d.hex' % h)) == g.stim[h]
        lines, streams = emulate(g, tmp)
        ok, text = mdh_check.check(name, tmp)
        assert ok, '\n'.join(text)
        if g.rings and not g.sc.loopback:
            import json
            info = json.load(open(os.path.join(tmp, 'expect', 'check.json')))
            lat = mdh_check.latency(info, os.path.join(tmp, 'out'))
            n = sum(len(es) for ep in g.rings.values()
                    for es in (ep[-1:] if g.sc.hw_reset else ep))
            assert lat and abs(lat[0] - 10.0) < 0.01 and lat[1] == n, 'latency %s' % (lat,)
            if g.sc.window_us:
                figs = mdh_check.latency_figures(info, os.path.join(tmp, 'out'),
                                                 mdh_check.read_figures(os.path.join(tmp, 'out')))
                assert 0 < figs['lat_frames_window'] < n and not figs.get('lat_late_frames'), figs
        planted_errors(g, tmp, lines, streams)
        return None, time.time() - t0
    except Exception as e:
        return '%s: %s\n%s' % (type(e).__name__, e, traceback.format_exc(limit=3)), \
            time.time() - t0
    finally:
        shutil.rmtree(tmp, ignore_errors=True)


def all_cases():
    out = []
    for name in cases.case_names():
        raw = cases.load_raw(name)
        assert raw.get('name') == name, 'case file %s names itself %s' % (name, raw.get('name'))
        for config in cases.configs_of(raw):
            out.append((name, config))
    return out


def main():
    t0 = time.time()
    passed = failed = 0
    for fn in TESTS:
        try:
            fn()
            print('ok    %s' % fn.__name__)
            passed += 1
        except Exception:
            print('FAIL  %s\n%s' % (fn.__name__, traceback.format_exc(limit=4)))
            failed += 1
    jobs = all_cases()
    # biggest first so the pool finishes together
    jobs.sort(key=lambda j: 'fullload' not in j[0])
    with multiprocessing.Pool(min(8, os.cpu_count() or 1)) as pool:
        for (name, config), (err, dt) in zip(jobs, pool.map(case_test, jobs, chunksize=1)):
            if err is None:
                print('ok    case %s %s (%.1f s)' % (name, config, dt))
                passed += 1
            else:
                print('FAIL  case %s %s: %s' % (name, config, err))
                failed += 1
    print('selftest time %.1f s' % (time.time() - t0))
    print('%d passed, %d failed' % (passed, failed))
    return 1 if failed else 0
