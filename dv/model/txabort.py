# Transmit aborts placed at one request near a frame's end (case key ``tx_abort_at``): on a
# one-slot channel each request sends one symbol, so the model knows which octet, FCS octet or
# flag the abort token meets (architecture.rst, Transmit engine, Commands).
import hdlc
from cases import CaseError, pulse_us
from linedown import alone, exact_schedule, pool_words

DONE_WITHIN_US = 250        # the abort's CMD_DONE: its next request, the write-back, the rewind
RESTART_AFTER = 4           # line frames from the abort to the start that sends the rest


def sched_from(tl, first, pos):
    """Frames first.. back to back from channel bit pos (MIN_FLAGS 1: shared flags)."""
    sched = []
    for i in range(first, len(tl.ring)):
        e = pos + tl.nbits(tl.ring[i]) + 8
        sched.append((i, pos, e))
        pos = e
    return sched


def place(sc, tl, ab):
    """One abort: written at the pulse of the line frame whose request would send octet m of
    frame k (m counts data then FCS octets; m = n + FCS: the closing flag's request, state
    CLOSE; m = n + FCS + 1: the request after the closing flag). Before it: a DATA or FCS
    frame is cut, the abort 0xFE follows its m octets; in CLOSE the documents leave open
    whether the frame counts as sent (closed by the idle flag) or is cut after its FCS; after
    the closing flag the frame is whole. Either way it is written back once, and the frames
    behind it stay owned and go out after the restart. Returns the plan's steps."""
    c = tl.o['chan']
    k, m = ab['frame'], ab['octets']
    fcs_n = tl.tx['fcs'] // 8
    sched = exact_schedule(sc, tl)
    if not 0 <= k < len(sched):
        raise CaseError('tx abort on channel %d: no frame %d' % (c, k))
    for i in range(k + 1):
        p = bytes(tl.ring[i])
        if tl.nbits(p) != 8 * (len(p) + fcs_n):
            raise CaseError('tx abort on channel %d: frame %d needs inserted zeros; one '
                            'symbol per request needs payload nostuff' % (c, i))
    n = len(tl.ring[k])
    if not 1 <= m <= n + fcs_n + 1:
        raise CaseError('tx abort on channel %d: octets %d outside 1..%d'
                        % (c, m, n + fcs_n + 1))
    region = 4 * tl.tx['units']
    thresh = tl.tx['thresh'] or min(16, tl.tx['units'])
    if sum(pool_words(tl)) + thresh + 2 > region:
        raise CaseError('tx abort on channel %d: the ring must fit its pool, so the DMA has '
                        'parked on it before the abort' % c)
    _, s_k, e_k = sched[k]
    f_abort = s_k // 8 + m              # one slot: 8 channel bits per line frame
    p = bytes(tl.ring[k])
    body = list(hdlc.stuff_bytes(p + hdlc.fcs_octets(p, tl.tx['fcs']))[0])
    tl.out = [{'kind': 'frame', 'payload': tl.ring[i], 'index': i, 'epoch': 0, 's': s, 'e': e,
               'wb': True} for i, s, e in sched[:k]]
    if m == n + fcs_n + 1:
        tl.out.append({'kind': 'frame', 'payload': tl.ring[k], 'index': k, 'epoch': 0,
                       's': s_k, 'e': e_k, 'wb': True})
    else:
        cut = body[:8 * m] + list(hdlc.ABORT)
        got = hdlc.decode_fast(bytes(list(hdlc.FLAG) + cut + [1] * 16))
        if len(got) != 1 or got[0].kind != 'abort':
            raise CaseError('tx abort on channel %d: the cut frame %d shows no abort' % (c, k))
        item = {'kind': 'abort', 'payload': tl.ring[k], 'index': k, 'epoch': 0, 's': s_k,
                'e': tl.cap[f_abort], 'wb': True, 'cut_bits': cut}
        entry = {'n': k, 'first': s_k, 'octets': got[0].octets.hex(), 'at': 'octet %d' % m,
                 'by': 'the abort'}
        if m == n + fcs_n:
            item['alt'] = True          # CLOSE: the whole frame is allowed too
            entry['whole'] = (p + hdlc.fcs_octets(p, tl.tx['fcs'])).hex()
        tl.out.append(item)
        sc.tx_cut.setdefault(c, []).append(entry)
    tl.free = tl.cap[f_abort]
    # the DMA read the whole ring at the start and parked on the descriptor after it
    tl.dry = [sched[0][1]]
    tl.sched = []
    tl.queue = list(range(k + 1, len(tl.ring)))
    tl.running = False
    steps = [{'hwy': sc.tx_hwy[c], 'frame': f_abort, 't': f_abort + 0.1,
              'actions': [('cmd', 'abort'), ('done_within', 'abort', 1, DONE_WITHIN_US),
                          ('ring_state', k + 1)]}]
    if tl.queue:
        # as at the first start: the restart's request takes the header with a flag, the
        # next request sends the first octet; the frames leave back to back
        f_r = f_abort + ab.get('restart_after', RESTART_AFTER)
        if f_r + 2 >= sc.nframes:
            raise CaseError('tx abort on channel %d: no room for the restart' % c)
        tl.running = True
        tl.sched = sched_from(tl, k + 1, tl.cap[f_r + 1])
        tl.queue = []
        steps.append({'hwy': sc.tx_hwy[c], 'frame': f_r, 't': f_r + 0.1,
                      'actions': [('cmd', 'start'), ('cmd', 'kick')]})
        sc.tx_not_before.setdefault(c, []).append([k + 1, tl.cap[f_r + 1]])
    return steps


def apply(sc, timelines):
    """Plans of the case's tx_abort_at entries (after the line-downs, before the commands of
    tx_expect). Each abort waits up to DONE_WITHIN_US for its CMD_DONE, so aborts written in
    program groups closer than that would move each other (the starts too): refused."""
    times = []
    for ab in sc.tx_abort_at:
        c = ab['chan']
        tl = timelines.get(c)
        if tl is None or any(x is not ab and x['chan'] == c for x in sc.tx_abort_at):
            raise CaseError('tx abort on channel %d: no transmit frames, or two aborts' % c)
        alone(sc, c)
        if any(ld['chan'] == c for ld in sc.line_downs):
            raise CaseError('tx abort on channel %d and a line-down' % c)
        steps = place(sc, tl, ab)
        sc.line_down_plans.append({'chan': c, 'steps': steps})
        for st in steps:
            times.append(pulse_us(sc, st['hwy'], st['frame']))
        times.append(pulse_us(sc, sc.tx_hwy[c], tl.tx['start_frame']))
    times.sort()
    for a, b in zip(times, times[1:]):
        if b - a < DONE_WITHIN_US + 100:
            raise CaseError('tx aborts: program steps %.0f us apart; a CMD_DONE wait would '
                            'move the next' % (b - a))
