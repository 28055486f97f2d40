# Checks a run's out/ against expect/: receive rings, transmit lines decoded
# with the map, events as a multiset per channel and type, measured figures.
import json
import os

import hdlc
from tdm import MapTimeline, demap, read_hex
from expect import OPS, event_key, info_text

MAX_REPORT = int(os.environ.get("MDH_MAX_REPORT", "20"))


def read_lines(path):
    if not os.path.exists(path):
        return None
    out = []
    with open(path) as fh:
        for line in fh:
            line = line.split('#', 1)[0].strip()
            if line:
                out.append(line)
    return out


def parse_rx(lines):
    out = []
    for line in lines or []:
        p = line.split()
        e = {'index': int(p[0], 0), 'status': int(p[1], 16),
             'data': bytes.fromhex(p[2]) if len(p) > 2 and p[2] != 'prefix' else b'',
             'loose': None}
        if 'prefix' in p:
            e['loose'] = int(p[p.index('prefix') + 1])
        out.append(e)
    return out


def compare_rx(c, exp, got, fails):
    # a returned entry always has a non-zero status word; zero = never written
    got = [g for g in got if g['status'] != 0]
    for n, (e, g) in enumerate(zip(exp, got)):
        if e['index'] != g['index']:
            fails.append('channel %d frame %d: expected ring index %d got %d'
                         % (c, n, e['index'], g['index']))
            return
        if e['loose'] is None:
            if e['status'] != g['status']:
                fails.append('channel %d frame %d status: expected %08x got %08x'
                             % (c, n, e['status'], g['status']))
            ed, gd = e['data'], g['data']
        else:
            glen = g['status'] & 0x3FFF
            if (e['status'] & ~0x3FFF) != (g['status'] & ~0x3FFF) or \
                    not e['loose'] <= glen <= (e['status'] & 0x3FFF):
                fails.append('channel %d frame %d status: expected %08x (LENGTH %d..%d) got %08x'
                             % (c, n, e['status'], e['loose'], e['status'] & 0x3FFF,
                                g['status']))
            ed, gd = e['data'][:glen], g['data']
        for k in range(min(len(ed), len(gd))):
            if ed[k] != gd[k]:
                fails.append('channel %d frame %d byte %d: expected %02x got %02x'
                             % (c, n, k, ed[k], gd[k]))
                break
        else:
            if len(ed) != len(gd):
                fails.append('channel %d frame %d: expected %d octets got %d'
                             % (c, n, len(ed), len(gd)))
    if len(exp) != len(got):
        fails.append('channel %d: expected %d receive frames got %d' % (c, len(exp), len(got)))


STATUS_LEN_VIOL, STATUS_OVERRUN, STATUS_ERR = 1 << 19, 1 << 20, 1 << 30


def rx_cut_matches(e, g, fcs):
    """g is frame e, or e cut by OVERRUN: the octets of the whole words stored before the
    region filled (architecture.rst, Pool writes), the other status bits unchanged, but
    LEN_VIOL where fewer than FCS + 1 octets were stored (registers.rst leaves open whether
    its "shorter than FCS + 1 octets" counts the frame's octets or those stored)."""
    if e['status'] == g['status'] and e['data'] == g['data']:
        return True
    n = g['status'] & 0x3FFF
    want = (e['status'] & ~0x3FFF) | STATUS_OVERRUN | STATUS_ERR
    have = g['status'] & ~0x3FFF
    if n < fcs // 8 + 1:
        have &= ~STATUS_LEN_VIOL
        want &= ~STATUS_LEN_VIOL
    return have == want and n < (e['status'] & 0x3FFF) and n % 4 == 0 \
        and g['data'] == e['data'][:n]


def compare_rx_lossy(c, exp, got, fails, fcs=16):
    """Where the timing decides which frames are LOST: the ring, from index 0, holds the
    offered frames in line order with some left out, each exact or cut by OVERRUN.
    Returns the number returned."""
    got = [g for g in got if g['status'] != 0]
    k = 0
    for n, g in enumerate(got):
        if g['index'] != n:
            fails.append('channel %d frame %d: ring index %d' % (c, n, g['index']))
            break
        while k < len(exp) and not rx_cut_matches(exp[k], g, fcs):
            k += 1
        if k == len(exp):
            fails.append('channel %d frame %d (status %08x, %s): not one of the frames offered '
                         'after the one before it, nor one cut by OVERRUN'
                         % (c, n, g['status'], g['data'][:12].hex() or 'no data'))
            break
        k += 1
    return len(got)


def compare_rx_bounded(c, exp, got, bound, fails):
    """A channel that got ERR: the first n expected frames, lo <= n <= hi; returns n."""
    got = [g for g in got if g['status'] != 0]
    lo, hi = bound
    if not lo <= len(got) <= hi:
        fails.append('channel %d: %d receive frames returned before its bus error, expected '
                     '%d..%d' % (c, len(got), lo, hi))
    n = min(len(got), len(exp))
    compare_rx(c, exp[:n], got[:n], fails)
    return len(got)


def tx_decode(bits, fcs, min_flags):
    """Transmit line of one channel -> lines: payload hex, ABORT, ERROR ..."""
    out = []
    n = 0
    for fr in hdlc.decode_fast(bits):
        if fr.kind != 'close':
            out.append('ABORT')
            n += 1
            continue
        f = hdlc.frame_fields(fr, fcs, 0)
        if f['non_octet']:
            out.append('ERROR frame %d: non-octet (%d bits)' % (n, fr.nbits))
        elif len(fr.octets) < fcs // 8 + 1:
            out.append('ERROR frame %d: short (%d octets)' % (n, len(fr.octets)))
        elif f['fcs_err']:
            out.append('ERROR frame %d: bad FCS (%s)' % (n, fr.octets.hex()))
        else:
            out.append(fr.octets[:-(fcs // 8)].hex())
        if fr.flags_before < min_flags:
            out.append('ERROR frame %d: %d flags before it, MIN_FLAGS %d'
                       % (n, fr.flags_before, min_flags))
        n += 1
    return out


def compare_tx(c, exp, got, fails):
    errors = [g for g in got if g.startswith('ERROR')]
    for e in errors[:3]:
        fails.append('channel %d transmit: %s' % (c, e))
    got = [g for g in got if not g.startswith('ERROR')]
    for n, (e, g) in enumerate(zip(exp, got)):
        if g in e.split('|'):
            continue                # one of the outcomes allowed
        e = e.split('|')[-1]        # a frame that matches none: against the whole frame
        if 'ABORT' in (e, g):
            fails.append('channel %d frame %d: expected %s got %s'
                         % (c, n, 'abort' if e == 'ABORT' else 'frame',
                            'abort' if g == 'ABORT' else 'frame'))
            return
        ed, gd = bytes.fromhex(e), bytes.fromhex(g)
        for k in range(min(len(ed), len(gd))):
            if ed[k] != gd[k]:
                fails.append('channel %d frame %d byte %d: expected %02x got %02x'
                             % (c, n, k, ed[k], gd[k]))
                break
        else:
            fails.append('channel %d frame %d: expected %d octets got %d'
                         % (c, n, len(ed), len(gd)))
        return
    if len(exp) != len(got):
        fails.append('channel %d: expected %d transmit frames got %d' % (c, len(exp), len(got)))


def compare_tx_lossy(c, exp, got, fails):
    """Where the timing decides which transmit frames underrun: every frame of the ring in
    order, each exact or aborted on the line. Returns the numbers of the aborted ones."""
    for e in [g for g in got if g.startswith('ERROR')][:3]:
        fails.append('channel %d transmit: %s' % (c, e))
    got = [g for g in got if not g.startswith('ERROR')]
    aborts = [n for n, g in enumerate(got) if g == 'ABORT']
    compare_tx(c, [('ABORT' if n in aborts else e) for n, e in enumerate(exp)], got, fails)
    return aborts


def check_accounting(rx_lost, tx_aborts, got, figs, out, fails, drops=(), exp=()):
    """No event silently lost (architecture.rst, Events; registers.rst, EQ_LOST and
    OVERFLOW): per channel at most one LOST event per frame left out of its ring and one
    UNDERRUN per frame aborted on its line (INFO its number); those not written are
    counted, so their sum equals the OVERFLOW counts plus EQ_LOST at the end. drops: events
    a highway's pending flag may drop (it keeps the newest state), counted the same way; an
    event written that exp expects for certain is not one of them."""
    lost_w, under_w, overflow = {}, {}, 0
    for t, d, c, info in got:
        if t == 4 and d == 0:
            lost_w[c] = lost_w.get(c, 0) + 1
            if info != 0:
                fails.append('events LOST dir 0 chan %d: INFO %04x' % (c, info))
        elif t == 3 and d == 1:
            under_w.setdefault(c, []).append(info)
        elif t == 11:
            overflow += info
    for c, n in sorted(lost_w.items()):
        if n > rx_lost.get(c, 0):
            fails.append('events LOST dir 0 chan %d: %d written, %d frames left out of the ring'
                         % (c, n, rx_lost.get(c, 0)))
    for c, infos in sorted(under_w.items()):
        left = [n & 0xFF for n in tx_aborts.get(c, [])]
        for v in infos:
            if v not in left:
                fails.append('events UNDERRUN dir 1 chan %d: INFO %04x, frames aborted on the '
                             'line %s' % (c, v, tx_aborts.get(c, [])))
                break
            left.remove(v)
    if 'eq_lost' not in figs:
        fails.append('figure eq_lost missing')
        return
    lost = sum(rx_lost.values())
    aborted = sum(len(v) for v in tx_aborts.values())
    written = sum(lost_w.values()) + sum(len(v) for v in under_w.values())
    src_w = 0
    for key in set(tuple(x) for x in drops):
        certain = sum(1 for ev in exp if tuple(ev) == key)
        src_w += max(0, sum(1 for ev in got if tuple(ev) == key) - certain)
    counted = overflow + int(figs['eq_lost'])
    with open(os.path.join(out, 'accounting.txt'), 'w') as fh:
        fh.write('rx_lost %d\ntx_aborted %d\nevents_written %d\noverflow_counts %d\n'
                 'eq_lost %d\nsource_drops %d\nsource_written %d\n'
                 % (lost, aborted, written, overflow, figs['eq_lost'], len(drops), src_w))
    if lost + aborted + len(drops) - written - src_w != counted:
        fails.append('events: %d frames LOST and %d aborted on the line, %d LOST and UNDERRUN '
                     'events written, %d of %d highway events that may drop written, so %d not '
                     'written; counted %d (OVERFLOW %d + EQ_LOST %d)'
                     % (lost, aborted, written, src_w, len(drops),
                        lost + aborted + len(drops) - written - src_w, counted, overflow,
                        figs['eq_lost']))


def compare_tx_cut(c, frames, cuts, not_before, fails):
    """Frames cut by a line loss or an abort command (by): the frame starts
    where the model placed it (so the cut fell in the part the case names)
    and is aborted after the octets that reached the line, or is whole where
    the entry allows it. Frames that must not start before a channel bit:
    the line, or the stopped channel, was not back before it."""
    for cut in cuts or []:
        n = cut['n']
        by = cut.get('by', 'the line loss')
        g = frames[n] if n < len(frames) else None
        if g is None:
            fails.append('channel %d frame %d: expected a frame cut in its %s by %s, '
                         'got nothing' % (c, n, cut['at'], by))
        elif g.first != cut['first']:
            fails.append('channel %d frame %d starts at channel bit %d, the model placed it at '
                         '%d: %s did not fall in its %s'
                         % (c, n, g.first, cut['first'], by, cut['at']))
        elif g.kind == 'close' and g.octets.hex() == cut.get('whole'):
            pass                    # the documents allow the whole frame here
        elif g.kind == 'close' or g.octets.hex() != cut['octets']:
            fails.append('channel %d frame %d: expected an abort after %d octets (%s in its '
                         '%s), got %s of %d octets %s'
                         % (c, n, len(cut['octets']) // 2, by, cut['at'], g.kind, len(g.octets),
                            g.octets[-8:].hex()))
    for n, bit in not_before or []:
        if n < len(frames) and frames[n].first < bit:
            fails.append('channel %d frame %d starts at channel bit %d, before bit %d (line or '
                         'channel not yet back)' % (c, n, frames[n].first, bit))


def compare_tx_ones(h, line, spans, S, fails):
    """While CTRL.ENABLE = 0 every transmit slot sends all ones (registers.rst, CTRL): the
    captured bytes of each span [lo, hi) are 0xFF."""
    for lo, hi in spans:
        if line is None or len(line) < hi:
            fails.append('highway %d: no captured transmit line up to frame %d' % (h, hi // S))
            continue
        bad = [k for k in range(lo, hi) if line[k] != 0xFF]
        if bad:
            k = bad[0]
            fails.append('highway %d frame %d slot %d: transmit byte %02x while CTRL.ENABLE = 0, '
                         'expected ff (%d of %d bytes from frame %d slot %d not ff)'
                         % (h, k // S, k % S, line[k], len(bad), hi - lo, lo // S, lo % S))


def compare_tx_bounded(c, exp, got, bound, fails):
    """A channel that got ERR: the first m expected frames, lo <= m <= hi, then an underrun
    abort where the bound allows (abort_at) or needs it (abort_need). Returns (m, abort)."""
    for e in [g for g in got if g.startswith('ERROR')][:3]:
        fails.append('channel %d transmit: %s' % (c, e))
    got = [g for g in got if not g.startswith('ERROR')]
    abort = bool(got) and got[-1] == 'ABORT'
    frames = got[:-1] if abort else got
    m = len(frames)
    if not bound['lo'] <= m <= bound['hi']:
        fails.append('channel %d: %d transmit frames before its bus error, expected %d..%d'
                     % (c, m, bound['lo'], bound['hi']))
    if abort and m not in bound['abort_at']:
        fails.append('channel %d: an abort after %d frames, possible after %s only'
                     % (c, m, bound['abort_at']))
    if not abort and m in bound['abort_need']:
        fails.append('channel %d: no abort after %d frames, the pool held half the region'
                     % (c, m))
    compare_tx(c, exp[:min(m, len(exp))], frames, fails)
    return m, abort


def compare_tx_wb(info, out, fails, sent=None):
    """Transmit write-backs per channel: ring indices in order, byte 3 = 0. A channel that
    got ERR writes back the first n, lo <= n <= hi and n <= frames sent. Returns the counts."""
    got = {}
    for r in read_lines(os.path.join(out, 'status_wr.txt')) or []:
        p = r.split()
        if p[1] == 't':
            got.setdefault(int(p[2]), []).append((int(p[3]), int(p[4], 16)))
    for c, want in sorted((int(c), v) for c, v in info['tx_wb'].items()):
        g = got.get(c, [])
        for n, (i, word) in enumerate(g):
            if word >> 24:
                fails.append('channel %d write-back %d (index %d): byte 3 %02x, expected 00'
                             % (c, n, i, word >> 24))
                break
        gi = [i for i, _ in g]
        bound = info.get('tx_wb_bounds', {}).get(str(c))
        if bound:
            hi = min(bound[1], (sent or {}).get(c, bound[1]))
            if gi != want[:len(gi)] or not bound[0] <= len(gi) <= hi:
                fails.append('channel %d transmit write-backs before its bus error: got %s, '
                             'expected the first %d..%d of %s' % (c, gi, bound[0], hi, want))
        elif gi != want:
            fails.append('channel %d transmit write-backs: expected indices %s got %s'
                         % (c, want, gi))
    return {c: len(v) for c, v in got.items()}


def reset_frames(info, out, fails):
    """Per highway: the last frame pulse at or before rst_ni fell and the last
    at or before it rose (figures rst_assert_ns, rst_release_ns), or None."""
    figs = read_figures(out)
    fp = read_pulses(info, out)
    if 'rst_assert_ns' not in figs or len(fp) != info['H']:
        fails.append('no reset time in out/figures.txt or no frame pulses')
        return None
    frames = {}
    for h, pulses in fp.items():
        at = [f for f, t in pulses.items() if t <= figs['rst_assert_ns']]
        up = [f for f, t in pulses.items() if t <= figs['rst_release_ns']]
        frames[h] = (max(at, default=0), max(up, default=0))
    return frames


def compare_pre(c, what, exp, got, n_got, least, compare, fails):
    """Frames before a hardware reset: the n_got frames got are a prefix of exp,
    compared by compare, and at least least of them."""
    sub = []
    if n_got > len(exp):
        sub.append('channel %d: %d %s frames, at most %d expected' % (c, n_got, what, len(exp)))
    else:
        compare(c, exp[:n_got], got, sub)
    if n_got < least:
        sub.append('channel %d: %d %s frames, at least %d expected' % (c, n_got, what, least))
    fails.extend('before the reset: ' + f for f in sub)


def parse_events(lines):
    """Event lines; an expected INFO may list the values allowed, a/b."""
    out = []
    for line in lines or []:
        p = line.split()
        info = tuple(None if v == '-' else int(v, 16) for v in p[3].split('/'))
        out.append((int(p[0], 0), int(p[1], 0), int(p[2], 0),
                    info if len(info) > 1 else info[0]))
    return out


def allowed(x):
    """INFO values an expected entry allows; None in them: it may be missing."""
    return x if isinstance(x, tuple) else (x,)


def is_subsequence(sub, seq):
    it = iter(seq)
    return all(any(x == y for y in it) for x in sub)


def holes_in(path):
    """Entries the harness lists as not written (their write got ERR, or a FRAME_DONE fenced
    on a failed write)."""
    with open(path) as fh:
        return sum(1 for line in fh if line.startswith('# entry') and 'not written' in line)


def ordered_costs(e, g, lo, hi, end, holes_ok):
    """Ways the got INFOs g follow the expected e in order, the first end of e cut after
    any of the first lo..hi: a bit mask of the counts of expected events, optional ones
    aside, left out (each one a hole; none unless holes_ok). 0: no way."""
    end = min(end, len(e))
    hi = min(hi, end)
    lo = min(lo, hi)
    if holes_ok and not any(isinstance(x, tuple) for x in e):
        # single values: the cut alone sets the count
        mask = 0
        for x in range(lo, hi + 1):
            if is_subsequence(g, e[:x] + e[end:]):
                mask |= 1 << (len(e) - (end - x) - len(g))
        return mask

    def step(reach, x):
        # reach: got events taken -> bit mask of holes so far
        a = allowed(x)
        nxt = {}
        for j, m in reach.items():
            if j < len(g) and g[j] in a:
                nxt[j + 1] = nxt.get(j + 1, 0) | m
            if None in a:
                nxt[j] = nxt.get(j, 0) | m
            elif holes_ok:
                nxt[j] = nxt.get(j, 0) | m << 1
        return nxt

    reach, cut = {0: 1}, {}
    for i in range(hi + 1):
        if i >= lo:
            for j, m in reach.items():
                cut[j] = cut.get(j, 0) | m
        if i < hi:
            reach = step(reach, e[i])
    for x in e[end:]:
        cut = step(cut, x)
    return cut.get(len(g), 0)


def unordered_costs(e, g, holes_ok):
    """The same for a multiset: every got INFO takes one expected entry that allows it."""
    def covered(order):
        # augmenting paths, entries in this order: the entries matched are the greedy
        # basis, so the count of not optional ones is the most (or least) possible
        owner = {}

        def augment(i, seen):
            for j, v in enumerate(g):
                if j not in seen and v in allowed(e[i]):
                    seen.add(j)
                    if j not in owner or augment(owner[j], seen):
                        owner[j] = i
                        return True
            return False

        for i in order:
            augment(i, set())
        if len(owner) < len(g):
            return None
        return sum(1 for i in owner.values() if None not in allowed(e[i]))

    must = [i for i, x in enumerate(e) if None not in allowed(x)]
    may = [i for i, x in enumerate(e) if None in allowed(x)]
    most = covered(must + may)
    if most is None:
        return 0
    least = covered(may + must) if holes_ok else most
    mask = sum(1 << (len(must) - k) for k in range(least, most + 1))
    return mask if holes_ok else mask & 1


def unordered_cmd(info):
    """A kick's CMD_DONE, and a refused command's (RESULT 2), are posted at once:
    outside the command order of their channel (architecture.rst, Commands)."""
    return info is not None and (info & 7 == 5 or (info >> 4) & 3 == 2)


def compare_events(exp, got, ignore, fails, cmd_order=False, bounds=None, holes=None,
                   fenced=None):
    """An expected INFO may be a tuple of the values allowed, None: the event may be
    missing. cmd_order: CMD_DONE in command order per channel and direction (architecture.rst, Commands),
    kicks and refused commands as a multiset; otherwise all as a multiset. bounds
    {key: (lo, hi, end)}: the first end expected events of key may end after any of the
    first lo..hi (those past hi cannot be; the rest are exact); holes: entries not
    written, each one (not optional) event of any key or, of fenced (lo, hi), a
    FRAME_DONE fenced on a failed write (not among the expected)."""
    def group(evs):
        g = {}
        for ev in evs:
            if (ev[0], ev[1]) in ignore or (ev[0], -1) in ignore:
                continue
            g.setdefault(event_key(ev), []).append(ev[3])
        return g
    ge, gg = group(exp), group(got)
    names = {1: 'FRAME_DONE', 2: 'RING_EMPTY', 3: 'UNDERRUN', 4: 'LOST', 5: 'BUS_ERR',
             6: 'CMD_DONE', 7: 'MAP_SWAPPED', 8: 'LOA', 9: 'CLK_LOSS', 10: 'TXF_UFL',
             11: 'OVERFLOW'}
    holes_ok = bounds is not None
    need = 1            # bit mask of the hole counts the missing events can make
    short = []
    for key in sorted(set(ge) | set(gg)):
        e, g = ge.get(key, []), gg.get(key, [])
        t, d, c = key
        what = 'events %s dir %s chan %s' % (names.get(t, t), d if d >= 0 else '-',
                                             c if c >= 0 else '-')
        if key[0] == 6 and not cmd_order:
            # a command that waits (stop) may complete after the next one
            mask = unordered_costs(e, g, holes_ok)
            e = sorted(e, key=lambda x: allowed(x)[0])
            g = sorted(g)
        elif key[0] == 6:
            # in command order, but kicks and refusals are posted at once: a multiset
            eo = [x for x in e if not all(unordered_cmd(v) for v in allowed(x))]
            eu = [x for x in e if all(unordered_cmd(v) for v in allowed(x))]
            go = [v for v in g if not unordered_cmd(v)]
            gu = [v for v in g if unordered_cmd(v)]
            m1 = ordered_costs(eo, go, len(eo), len(eo), len(eo), holes_ok)
            m2 = unordered_costs(eu, gu, holes_ok)
            mask = 0
            for k in range(m1.bit_length()):
                if m1 >> k & 1:
                    mask |= m2 << k
            if not mask:
                e, g = (eo, go) if not m1 else (sorted(eu, key=lambda x: allowed(x)[0]),
                                                sorted(gu))
        else:
            lo, hi, end = (bounds or {}).get(key, (len(e), len(e), len(e)))
            mask = ordered_costs(e, g, lo, hi, end, holes_ok)
        if mask:
            least = (mask & -mask).bit_length() - 1
            if least:
                short.append('%s %d' % (what, least))
            total = 0
            for k in range(mask.bit_length()):
                if mask >> k & 1:
                    total |= need << k
            need = total
            continue
        if bounds and key in bounds:
            lo, hi, _ = bounds[key]
            fails.append('%s: got %d %s, expected %s (of the first %d, %d at least)'
                         % (what, len(g), ['%04x' % v for v in g[:8]],
                            [info_text(x) for x in e[:8]], hi, lo))
            continue
        must = sum(1 for x in e if None not in allowed(x))
        bad = [i for i in range(min(len(e), len(g))) if g[i] not in allowed(e[i])]
        if must == len(e) and len(e) == len(g) and bad:
            fails.append('%s event %d: expected info %s got %04x'
                         % (what, bad[0], info_text(e[bad[0]]), g[bad[0]]))
        else:
            fails.append('%s: expected %s got %d (expected info %s, got %s)'
                         % (what, len(e) if must == len(e) else '%d..%d' % (must, len(e)),
                            len(g), ' '.join(info_text(x) for x in e[:12]),
                            ' '.join('%04x' % x for x in g[:12])))
    if holes_ok and fenced:
        wide = 0
        for k in range(fenced[0], fenced[1] + 1):
            wide |= need << k
        need = wide
        short.insert(0, 'FRAME_DONEs fenced on failed writes %d..%d' % tuple(fenced))
    if holes_ok and not need >> (holes or 0) & 1:
        fails.append('events: %d holes in the queue, the events missing need %d..%d (%s)'
                     % (holes or 0, (need & -need).bit_length() - 1, need.bit_length() - 1,
                        ', '.join(short[:6]) or 'none missing'))


def event_bounds(info, exp, ring_n, tx_res, wb_n):
    """Bounds of the events of channels that got ERR, capped by what their ring and
    write-backs show; the UNDERRUN of an abort seen on the line is added to exp."""
    bounds = {}
    for t, d, c, lo, end, link in info['ev_bounds']:
        hi = end
        if link == 'rx' and c in ring_n:
            hi = min(hi, ring_n[c])
        elif link == 'wb':
            hi = min(hi, wb_n.get(c, 0))
        elif link == 'abort':
            m, abort = tx_res.get(c, (0, False))
            if abort:
                exp.append((t, d, c, m & 0xFF))
            lo = hi = end = int(abort)
        bounds[(t, d, c)] = (min(lo, hi), hi, end)
    return bounds, info.get('event_holes', 0)


def fence_holes(info, ring_n, wb_n):
    """The fewest and most FRAME_DONE slots left unwritten because their status write or
    write-back failed or was cancelled, with the counts written that the rings and
    write-backs show."""
    lo = hi = 0
    for f in info.get('ev_fence', []):
        seen = {'rx': ring_n, 'wb': wb_n}.get(f['link'], {})
        w_lo, w_hi = f['written']
        if f['chan'] in seen:
            w_lo = w_hi = min(max(seen[f['chan']], w_lo), w_hi)
        lo += max(0, f['queued'][0] - w_hi)
        hi += max(0, f['queued'][1] - w_lo)
    return lo, hi


def check_fence_figures(info, figs, fence, fails):
    """Hole figures where FRAME_DONEs fenced on failed writes leave slots with no write:
    eq_prod_gap counts those, an event ERR rule on such a slot never fires, every hole counts
    in EQ_LOST and sets IRQ_STATUS.BUS_ERR."""
    keys = ('bus_errors', 'ev_err_slots', 'eq_prod_gap', 'eq_lost', 'irq_bus_err')
    missing = [k for k in keys if k not in figs]
    if missing:
        fails.append('figures %s missing' % ' '.join(missing))
        return
    rules, nb = info['event_holes'], info['bus_error_count']
    gap, err = figs['eq_prod_gap'], figs['ev_err_slots']
    if not fence[0] <= gap <= fence[1]:
        fails.append('figure eq_prod_gap = %g, expected %d..%d FRAME_DONEs fenced on failed '
                     'writes' % (gap, fence[0], fence[1]))
    if not max(0, rules - gap) <= err <= rules:
        fails.append('figure ev_err_slots = %g, expected %d event ERRs (less those on the %g '
                     'slots not written)' % (err, rules, gap))
    if figs['bus_errors'] != nb + err:
        fails.append('figure bus_errors = %g, expected %d + ev_err_slots %g'
                     % (figs['bus_errors'], nb, err))
    if figs['eq_lost'] != err + gap:
        fails.append('figure eq_lost = %g, expected ev_err_slots + eq_prod_gap = %g'
                     % (figs['eq_lost'], err + gap))
    if figs['eq_lost'] and figs['irq_bus_err'] != 1:
        fails.append('figure irq_bus_err = %g with %g holes' % (figs['irq_bus_err'],
                                                               figs['eq_lost']))


def read_pulses(info, out):
    """{h: {frame: time ns}} from out/fp_hwy<h>.txt."""
    fp = {}
    for h in range(info['H']):
        rows = read_lines(os.path.join(out, 'fp_hwy%d.txt' % h))
        if rows:
            fp[h] = dict((int(r.split()[0]), float(r.split()[1])) for r in rows)
    return fp


def read_figures(out):
    figs = {}
    for line in read_lines(os.path.join(out, 'figures.txt')) or []:
        p = line.split()
        if len(p) >= 2:
            try:
                figs[p[0]] = float(p[1])
            except ValueError:
                pass
    return figs


def latency_pairs(info, out):
    """Closing flag (model: frame and line bit) to the acknowledge of its
    status write (harness: out/status_wr.txt), with frame pulse times from
    out/fp_hwy<h>.txt. Pairs the n-th expected frame of a channel with its
    n-th receive status write (after a hardware reset: since its release).
    Returns [(flag time ns, latency ns)], or None without pulses or writes."""
    S = info['S']
    fp = read_pulses(info, out)
    since = read_figures(out).get('rst_release_ns', 0.0) if 'hw_reset' in info else 0.0
    wr = {}
    for r in read_lines(os.path.join(out, 'status_wr.txt')) or []:
        p = r.split()
        if p[1] == 'r' and float(p[0]) >= since:
            wr.setdefault(int(p[2]), []).append(float(p[0]))
    if not fp or not wr:
        return None
    pairs = []
    for c, closes in info['rx_close'].items():
        h = info['rx_hwy'][c]
        times = sorted(wr.get(int(c), []))
        pulses = fp.get(h, {})
        for (f, p), t_ack in zip(closes, times):
            if f not in pulses or f + 1 not in pulses:
                continue
            bit = (pulses[f + 1] - pulses[f]) / (8 * S)
            t_flag = pulses[f] + p * bit
            pairs.append((t_flag, t_ack - t_flag))
    return pairs


def latency(info, out):
    """Worst latency (us) and frames counted, over the whole run."""
    pairs = latency_pairs(info, out)
    if pairs is None:
        return None
    return max([0.0] + [lat for _, lat in pairs]) / 1000.0, len(pairs)


def latency_figures(info, out, figs):
    """lat_max_us and lat_frames; with a loaded window (window_open_ns, window_close_ns)
    the same over the frames whose closing flag falls inside it; with a latency target
    <= X, the frames above X (lat_late_frames, and _window)."""
    pairs = latency_pairs(info, out)
    if pairs is None:
        return {}
    rule = info['targets'].get('lat_max_us', '')
    limit = float(rule[2:]) * 1000.0 if rule.startswith('<=') else None
    sets = [('', pairs)]
    if 'window_open_ns' in figs and 'window_close_ns' in figs:
        sets.append(('_window', [x for x in pairs if figs['window_open_ns'] <= x[0] <=
                                 figs['window_close_ns']]))
    res = {}
    for suffix, got in sets:
        res['lat_max_us' + suffix] = max([0.0] + [lat for _, lat in got]) / 1000.0
        res['lat_frames' + suffix] = len(got)
        if limit is not None:
            res['lat_late_frames' + suffix] = sum(1 for _, lat in got if lat > limit)
    return res


def check_figures(info, out, fails, fence=None):
    targets = info['targets']
    lines = read_lines(os.path.join(out, 'figures.txt'))
    figs = read_figures(out)
    for key in ('tb_errors', 'prog_errors'):
        if figs.get(key, 0):
            fails.append('harness reported %d errors (%s)' % (figs[key], key))
    if 'lat_max_us' not in figs and info.get('rx_close'):
        lat = latency_figures(info, out, figs)
        if lat:
            figs.update(lat)
            with open(os.path.join(out, 'latency.txt'), 'w') as fh:
                for key in sorted(lat):
                    fh.write('%s %s\n' % (key, ('%.3f' if key.startswith('lat_max') else '%d')
                                          % lat[key]))
    if info.get('ev_fence'):
        check_fence_figures(info, figs, fence, fails)
    if not targets:
        return
    if lines is None:
        fails.append('no out/figures.txt for the targets')
        return
    for key, rule in sorted(targets.items()):
        if key not in figs:
            fails.append('figure %s missing' % key)
            continue
        v = figs[key]
        for op in ('<=', '>=', '==', '<', '>'):
            if rule.startswith(op):
                lim = float(rule[len(op):])
                ok = {'<=': v <= lim, '>=': v >= lim, '==': v == lim, '<': v < lim,
                      '>': v > lim}[op]
                if not ok:
                    fails.append('figure %s = %g, target %s' % (key, v, rule))
                break


def check(case, rundir, write_decoded=True, parts=('rx', 'tx', 'events', 'figures')):
    """Returns (passed, lines to print)."""
    exp = os.path.join(rundir, 'expect')
    out = os.path.join(rundir, 'out')
    fails = []
    with open(os.path.join(exp, 'check.json')) as fh:
        info = json.load(fh)
    ring_n = {}
    hw = info.get('hw_reset')
    lossy = info.get('loss_accounting', False)
    rx_lost, tx_aborts = {}, {}
    for c in info['rx_chans'] if 'rx' in parts else []:
        e = parse_rx(read_lines(os.path.join(exp, 'rx_ch%d.txt' % c)))
        g = parse_rx(read_lines(os.path.join(out, 'rx_ch%d.txt' % c)) or [])
        if str(c) in info.get('rx_rearm', {}):
            # the first lap as software read it before giving each descriptor again
            first = [x.split(None, 1)[1] for x in
                     read_lines(os.path.join(out, 'rearm_rx.txt')) or [] if int(x.split()[0]) == c]
            g = parse_rx(first) + g
        bound = info.get('rx_bounds', {}).get(str(c))
        if lossy:
            rx_lost[c] = len(e) - compare_rx_lossy(c, e, g, fails, info['rx_fcs'][str(c)])
        elif bound:
            ring_n[c] = compare_rx_bounded(c, e, g, bound, fails)
        else:
            compare_rx(c, e, g, fails)
        if hw:
            e = parse_rx(read_lines(os.path.join(exp, 'pre_rx_ch%d.txt' % c)))
            g = [x for x in parse_rx(read_lines(os.path.join(out, 'pre_rx_ch%d.txt' % c)))
                 if x['status'] != 0]
            compare_pre(c, 'receive', e, g, len(g), hw['pre_rx_min'][str(c)], compare_rx, fails)
    tx_chans = {int(c): v for c, v in info['tx_chans'].items()}
    tx_res = {}
    wb_n = {}
    if tx_chans and 'tx' in parts:
        tl = MapTimeline(info['H'], info['S'])
        tl.versions = {int(h): [(f0, tuple(tuple(e) if e else None for e in tab))
                                for f0, tab in vers]
                       for h, vers in info['tx_map'].items()}
        lines = {}
        for h in range(info['H']):
            path = os.path.join(out, 'txline_hwy%d.hex' % h)
            if os.path.exists(path):
                lines[h] = read_hex(path)
        hwy_of = tl.chan_hwy()
        streams = demap(tl, lines, set(tx_chans))
        at_reset = reset_frames(info, out, fails) if hw else None
        if at_reset:
            cap = tl.capacity(max(len(x) // info['S'] for x in lines.values()))
        for c, cfg in sorted(tx_chans.items()):
            if c in info.get('tx_unchecked', []):
                continue
            e = read_lines(os.path.join(exp, 'tx_ch%d.txt' % c))
            if c in hwy_of and hwy_of[c] not in lines:
                if e:
                    fails.append('channel %d: no captured line for highway %d' % (c, hwy_of[c]))
                continue
            bits = streams.get(c, [])
            if at_reset and c in cap:
                # before the frame holding the reset; from two frames after its release
                # (the highway hunts again), when the line is idle until the restart
                r, up = at_reset[hwy_of[c]]
                pre = bits[:cap[c][r]]
                bits = bits[cap[c][min(up + 2, len(cap[c]) - 1)]:]
                got = tx_decode(pre, cfg['fcs'], cfg['min_flags'])
                if write_decoded:
                    with open(os.path.join(out, 'pre_tx_ch%d.txt' % c), 'w') as fh:
                        fh.write('# decoded from the captured line before the reset\n')
                        fh.write(''.join(x + '\n' for x in got))
                compare_pre(c, 'transmit', read_lines(os.path.join(exp, 'pre_tx_ch%d.txt' % c)),
                            got, sum(1 for x in got if not x.startswith('ERROR')),
                            hw['pre_tx_min'][str(c)], compare_tx, fails)
            got = tx_decode(bits, cfg['fcs'], cfg['min_flags'])
            if write_decoded:
                with open(os.path.join(out, 'tx_ch%d.txt' % c), 'w') as fh:
                    fh.write('# decoded from the captured transmit line\n')
                    fh.write(''.join(x + '\n' for x in got))
            bound = info.get('tx_bounds', {}).get(str(c))
            if lossy:
                tx_aborts[c] = compare_tx_lossy(c, e or [], got, fails)
            elif bound:
                tx_res[c] = compare_tx_bounded(c, e, got, bound, fails)
            else:
                compare_tx(c, e, got, fails)
            want = info.get('tx_abort_prefix', {}).get(str(c))
            if want:
                frames = list(hdlc.decode_fast(streams.get(c, [])))
                for n, hexp in sorted((int(n), v) for n, v in want.items()):
                    g = frames[n] if n < len(frames) else None
                    if g is None or g.kind == 'close' or g.octets.hex() != hexp:
                        fails.append('channel %d frame %d: expected an abort after %d octets '
                                     '%s, got %s' % (c, n, len(hexp) // 2, hexp[:16],
                                                     'nothing' if g is None else '%s of %d '
                                                     'octets %s' % (g.kind, len(g.octets),
                                                                    g.octets[:8].hex())))
            cuts = info.get('tx_cut', {}).get(str(c))
            not_before = info.get('tx_not_before', {}).get(str(c))
            if cuts or not_before:
                compare_tx_cut(c, list(hdlc.decode_fast(streams.get(c, []))), cuts, not_before,
                               fails)
        for h, spans in sorted(info.get('tx_ones', {}).items()):
            compare_tx_ones(int(h), lines.get(int(h)), spans, info['S'], fails)
        if 'tx_wb' in info:
            wb_n = compare_tx_wb(info, out, fails, {c: m for c, (m, _) in tx_res.items()})
    fence = fence_holes(info, ring_n, wb_n)
    if info['events'] != 'off' and 'events' in parts:
        e = parse_events(read_lines(os.path.join(exp, 'events.txt')))
        got = read_lines(os.path.join(out, 'events.txt'))
        if got is None:
            fails.append('no out/events.txt')
        else:
            bounds = holes = None
            if 'ev_bounds' in info:
                bounds, holes = event_bounds(info, e, ring_n, tx_res, wb_n)
                have = holes_in(os.path.join(out, 'events.txt'))
                if fence != (0, 0):
                    # an event ERR rule on a fenced slot never fires
                    if not max(holes, fence[0]) <= have <= holes + fence[1]:
                        fails.append('events: %d entries not written, expected %d..%d (%d event '
                                     'ERRs, %d..%d FRAME_DONEs fenced on failed writes)'
                                     % (have, max(holes, fence[0]), holes + fence[1], holes,
                                        fence[0], fence[1]))
                    holes = have
                elif have != holes:
                    fails.append('events: %d entries not written, expected %d' % (have, holes))
            ignore = set(tuple(x) for x in info['events_ignore'])
            if lossy:
                # LOST, UNDERRUN and OVERFLOW by count (check_accounting), the rest exact
                ignore |= {(4, 0), (3, 1), (11, -1)}
                if 'rx' in parts and 'tx' in parts:
                    check_accounting(rx_lost, tx_aborts, parse_events(got), read_figures(out),
                                     out, fails, info.get('source_drops', []), e)
            compare_events(e, parse_events(got), ignore, fails, info.get('cmd_order', False),
                           bounds, holes, fence)

    if 'figures' in parts:
        check_figures(info, out, fails, fence)
    if not fails:
        return True, ['PASS %s' % case]
    text = ['FAIL %s: %s' % (case, fails[0])]
    text += ['  also: %s' % f for f in fails[1:MAX_REPORT]]
    if len(fails) > MAX_REPORT:
        text.append('  (%d more)' % (len(fails) - MAX_REPORT))
    return False, text
