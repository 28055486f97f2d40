# Transmit line-down cases (case key ``line_downs``): the model places a loss of
# alignment or a stopped bit clock inside a chosen frame's data, FCS or closing
# flag (architecture.rst, Transmit engine, Line down), or issues a transmit stop
# while the line is down (Commands); design review R5 and R6.
import math

import hdlc
from cases import CLK_LOSS_US, CaseError, clk_stop_us, pulse_us, reset_us
from expect import EV_CLK_LOSS, EV_LOA, EV_RING_EMPTY, EV_UNDERRUN, frame_at, frame_time

START_TO_REQUEST_US = 30.0   # start written at the frame pulse; the header lands long before
STOP_WINDOW_US = 450.0       # start, DMA fill (150), stop, CMD_DONE wait (200), checks
PARTS = ('data', 'fcs', 'flag')


def up_frame(sc, ld, f_down):
    """Frame at whose pulse the highway is ALIGNED again (frame-pulse check):
    missing pulses at n .. n+m-1 give LOA at n+3; the pulse at n+3 is judged
    in the same edge and not taken, so HUNT takes the first pulse after
    max(n+3, n+m-1) and CONFIRM ends a frame later. A clock stopped before
    f_down returns in HUNT (force-hunt): CONFIRM at f_down+1, ALIGNED at +2."""
    if ld['kind'] == 'loa':
        m = ld.get('pulses', 3)
        if m < 3:
            raise CaseError('line-down: a loss of alignment needs three missing pulses')
        return f_down - 3 + max(5, m + 1)
    if ld['kind'] == 'clk_stop':
        return f_down + 2
    raise CaseError('line-down kind %s' % ld['kind'])


def fault(sc, ld, h, f_down, f_up):
    """Stimulus and highway events of one line-down; receive words of the
    highway are 0xFF while it is not aligned (one frame earlier possible)."""
    if ld['kind'] == 'loa':
        n = f_down - 3
        if n <= sc.lead:
            raise CaseError('line-down on highway %d inside the lead-in' % h)
        sc.fp_faults = sc.fp_faults + [{'hwy': h, 'frame': f, 'kind': 'missing'}
                                       for f in range(n, n + ld.get('pulses', 3))]
        events = [(EV_LOA, 0, h, 1, float(f_down)), (EV_LOA, 0, h, 0, float(f_up))]
    else:
        us = ld.get('us', 200)
        if us < CLK_LOSS_US[sc.config] + 4 * 125.0 / sc.S + 50:     # watchdog, word time
            raise CaseError('line-down: a clock stop of %d us may end before CLK_LOSS' % us)
        st = {'hwy': h, 'frame': f_down, 'us': us}
        if ld.get('bit'):
            st['bit'] = ld['bit']
        if st in sc.clk_stops:
            return []           # a second plan in the same stop: its events are given
        sc.clk_stops = sc.clk_stops + [st]
        # LOA(1) comes with CLK_LOSS(1) (expect.clk_loss_loa)
        events = [(EV_CLK_LOSS, 0, h, 1, float(f_down)), (EV_CLK_LOSS, 0, h, 0, f_down + 0.2),
                  (EV_LOA, 0, h, 0, float(f_up))]
        if ld.get('bit'):
            # stopped before the first alignment: the watchdog is armed once the lane is out
            # of reset, so CLK_LOSS comes; the highway was never aligned, so an LOA(1) with
            # it may or may not be posted; the first alignment's LOA(0) (setup) follows
            events = [(EV_CLK_LOSS, 0, h, 1, float(f_down)),
                      (EV_LOA, 0, h, (1, None), float(f_down)),
                      (EV_CLK_LOSS, 0, h, 0, f_down + 0.2)]
    if f_up + 4 >= sc.nframes - 2:
        raise CaseError('line-down on highway %d too close to the end' % h)
    sc.rx_substitute = sc.rx_substitute + [{'hwy': h, 'frames': [f_down, f_down - 1],
                                            'count': f_up - f_down}]
    return events


def alone(sc, c):
    """The plan owns the channel's commands; nothing else may move its timing."""
    if any(cmd['chan'] == c and cmd.get('dir') == 'tx' for cmd in sc.cmds) or \
            any(u['chan'] == c for u in sc.underruns) or \
            any(b['chan'] == c and b['dir'] == 'tx' for b in sc.bus_errors):
        raise CaseError('line-down channel %d has commands, underruns or bus errors' % c)
    h = sc.tx_hwy[c]
    if any(ch[1] == h and ch[2] == 'tx' for ch in sc.changes):
        raise CaseError('line-down channel %d: transmit map changes on its highway' % c)


def pool_words(tl):
    return [(len(p) + 3) // 4 + 1 for p in tl.ring]          # header word and data


def exact_schedule(sc, tl):
    """Channel bit positions (s, e) of every frame, exact, for a channel on one
    full timeslot started at frame sf with MIN_FLAGS 1 and flag idle. Each
    request carries 8 bits and every idle symbol is a flag, so symbols start
    at frame boundaries. The slot's request in frame sf comes at least
    START_TO_REQUEST_US after the start, when the header is in the pool: it
    takes the header and sends a flag, and the frame starts with the next
    request (frame sf + 1). The closing flag is the next frame's opening flag
    while that frame is whole in the pool."""
    o, tx = tl.o, tl.tx
    c = o['chan']
    slots = o['tx_slots']
    if len(slots) != 1 or slots[0][1] != 0xFF:
        raise CaseError('line-down channel %d: one full timeslot (exact bit positions)' % c)
    if (slots[0][0] - 1) * 125.0 / sc.S < START_TO_REQUEST_US:
        raise CaseError('line-down channel %d: slot %d is requested too soon after the start'
                        % (c, slots[0][0]))
    if tx['min_flags'] != 1 or tx['idle'] != 'flags' or tx['start_frame'] is None:
        raise CaseError('line-down channel %d: MIN_FLAGS 1, flag idle and tx.start_frame' % c)
    words = pool_words(tl)
    region = 4 * tx['units']
    if any(a + b >= region for a, b in zip(words, words[1:])):
        raise CaseError('line-down channel %d: two consecutive frames must fit its pool' % c)
    pos = tl.cap[tx['start_frame'] + 1]
    sched = []
    for i, p in enumerate(tl.ring):
        e = pos + tl.nbits(p) + 8
        sched.append((i, pos, e))
        pos = e
    return sched


def cut_frame(sc, tl, ld, up_at):
    """R5: the line goes down inside part ld['at'] of frame ld['frame']: the
    frame's bits up to the loss reach the line, then all ones; the engine
    aborts it as an underrun (UNDERRUN with the frame's sent number, written
    back as sent). Returns the frame at whose pulse the line is lost."""
    c = tl.o['chan']
    k = ld['frame']
    sched = exact_schedule(sc, tl)
    if not 0 <= k < len(sched):
        raise CaseError('line-down channel %d: no frame %d' % (c, k))
    p = bytes(tl.ring[k])
    _, s_k, e_k = sched[k]
    body = list(hdlc.stuff_bytes(p + hdlc.fcs_octets(p, tl.tx['fcs']))[0]) + list(hdlc.FLAG)
    data_end = s_k + len(hdlc.stuff_bytes(p)[0])
    flag_at = e_k - 8
    lo, hi = {'data': (s_k, data_end), 'fcs': (data_end, flag_at), 'flag': (flag_at, e_k)}[ld['at']]
    # a bit of the part on the line and a bit lost: lo < cap[f] < hi
    cand = [f for f in range(len(tl.cap)) if lo < tl.cap[f] < hi]
    if not cand:
        raise CaseError('line-down channel %d: no frame boundary inside the %s of frame %d '
                        '(stuffed zeros a multiple of 8); choose another frame'
                        % (c, ld['at'], k))
    f_down = min(cand, key=lambda f: abs(2 * tl.cap[f] - lo - hi))
    cut = body[:tl.cap[f_down] - s_k]
    got = hdlc.decode_fast(bytes(list(hdlc.FLAG) + cut + [1] * 16))
    if len(got) != 1 or got[0].kind != 'abort':
        raise CaseError('line-down channel %d: the cut frame %d shows no abort' % (c, k))
    f_up = up_at(f_down)
    f_start = f_up
    restart_evs = []
    if ld.get('stop'):
        f_start = stop_in_skip(sc, tl, ld, k, (tl.cap[f_down] - s_k) // 8, f_down, f_up)
        # The ring was read whole before the stop, so the restart's start parks on it
        # again (RING_EMPTY at each ring-empty park); its kick parks once more unless it
        # comes while the first fetch is still in flight.
        restart_evs = [(EV_RING_EMPTY, 1, c, 0, frame_time(tl.cap, tl.cap[f_start]) + 0.01),
                       (EV_RING_EMPTY, 1, c, (0, None),
                        frame_time(tl.cap, tl.cap[f_start]) + 0.02)]
    tl.sched = []
    tl.out = [{'kind': 'frame', 'payload': tl.ring[i], 'index': i, 'epoch': 0, 's': s, 'e': e,
               'wb': True} for i, s, e in sched[:k]]
    tl.out.append({'kind': 'abort', 'payload': tl.ring[k], 'index': k, 'epoch': 0, 's': s_k,
                   'e': tl.cap[f_down], 'wb': True, 'cut_bits': cut})
    tl.free = tl.cap[f_down]
    # the frames after it start once the line is back and MIN_FLAGS flags are out
    tl.queue = list(range(k + 1, len(tl.ring)))
    tl.running = False
    tl.start(tl.cap[f_start])
    sc.tx_cut.setdefault(c, []).append({'n': k, 'first': s_k, 'octets': got[0].octets.hex(),
                                        'at': ld['at']})
    if k + 1 < len(tl.ring):
        sc.tx_not_before.setdefault(c, []).append([k + 1, tl.cap[f_start]])
    # the frame's sent number: the frames sent before it since the reset
    return f_down, [(EV_UNDERRUN, 1, c, k & 0xFF, frame_time(tl.cap, tl.cap[f_down]))] + \
        restart_evs


def stop_in_skip(sc, tl, ld, k, sent, f_down, f_up):
    """architecture.rst, Commands: a stop written while the line is down, right after the loss
    cut frame k in its data, finds the engine skipping the rest of that frame
    (or, if the skip is already over, waiting at the next header): it finishes
    the skip and stops at the next header, so no later frame is touched. The
    skip takes at most one request per octet left, one line frame each on one
    timeslot; then the stop's CMD_DONE comes within 200 us, and a start with
    its kick sends frames k+1 on, exact. Returns the frame of that start."""
    c = tl.o['chan']
    h = sc.tx_hwy[c]
    if ld['at'] != 'data' or ld['kind'] != 'loa':
        raise CaseError('line-down stop in SKIP on channel %d: a loss of alignment in the data'
                        % c)
    if f_up < f_down + 2:
        raise CaseError('line-down stop in SKIP on channel %d: the line is back too soon' % c)
    # the stop's first step waits for the DMA to finish the frame it is reading: only
    # if the whole ring fits the pool does the token find the engine in SKIP
    if sum(pool_words(tl)) > 4 * tl.tx['units'] - 2:
        raise CaseError('line-down stop in SKIP on channel %d: the ring must fit its pool' % c)
    rest = len(tl.ring[k]) + tl.tx['fcs'] // 8 - sent
    f_restart = max(f_up, f_down + 1 + rest) + 2
    if f_restart + 4 >= sc.nframes - 2:
        raise CaseError('line-down stop in SKIP on channel %d: no room for the restart' % c)
    steps = [{'hwy': h, 'frame': f_down + 1, 't': f_down + 1.1,
              'actions': [('not_aligned', h), ('cmd', 'stop')]},
             {'hwy': h, 'frame': f_restart, 't': f_restart + 0.1,
              'actions': [('done_within', 'stop', 1, 200), ('cmd', 'start'), ('cmd', 'kick')]}]
    sc.line_down_plans.append({'chan': c, 'steps': steps})
    return f_restart


def stop_while_down(sc, tl, ld, up_at):
    """R6: the channel is started while the line is down, the DMA fetches the
    whole ring into the pool (fetched minus returned reaches the ring size, so
    it neither parks nor stops inside a frame), no frame starts; a stop then
    completes at once: CMD_DONE within the wait, no descriptor written back
    (TX_TAIL 0, every OWN = 1). After the line is back a start sends the pool,
    every frame exact and in order, none before the start."""
    c, tx = tl.o['chan'], tl.tx
    h = sc.tx_hwy[c]
    n = len(tl.ring)
    if n < 2 or n & (n - 1):
        raise CaseError('line-down stop on channel %d: the ring must be full (2^k frames)' % c)
    if sum(pool_words(tl)) > 4 * tx['units'] - 2:
        raise CaseError('line-down stop on channel %d: the ring must fit its pool' % c)
    if tx['start_frame'] is not None:
        raise CaseError('line-down stop on channel %d: the plan starts the channel' % c)
    f_down = ld['frame']
    f_up = up_at(f_down)
    op = ld.get('op', 'stop')
    checks = [('cmd', 'start'), ('cmd', 'kick'), ('wait_us', 150), ('not_aligned', h),
              ('cmd', op), ('done_within', op, 1, 200)]
    if op == 'stop':
        checks += [('tx_tail', 0), ('owned',)]
    elif op == 'abort':
        # nothing was sent: written back none, head rewound to the tail (architecture.rst,
        # Commands), every descriptor still owned
        checks += [('ring_state', 0)]
    else:
        raise CaseError('line-down at stop: op stop or abort')
    restart = [('cmd', 'start'), ('cmd', 'kick')]
    if ld['kind'] == 'loa':
        if (f_up - f_down - 1) * 125.0 < STOP_WINDOW_US + 100:
            raise CaseError('line-down stop on channel %d: the line is down too briefly; '
                            'miss more pulses' % c)
        steps = [{'hwy': h, 'frame': f_down + 1, 't': f_down + 1.1, 'actions': checks},
                 {'hwy': h, 'frame': f_up + 2, 't': f_up + 2.1, 'actions': restart}]
        f_restart = f_up + 2
    else:
        # timed on another highway's pulses while this one has no clock
        others = [x for x in range(sc.H) if x != h]
        if not others:
            raise CaseError('line-down stop with a stopped clock needs a second highway')
        h0 = others[0]
        t_stop = clk_stop_us(sc, {'hwy': h, 'frame': f_down, 'bit': ld.get('bit', 0)})
        us = ld.get('us', 200)
        t_a = t_stop + 2 * CLK_LOSS_US[sc.config] + 100
        m0 = math.ceil((t_a - sc.phase_ns[h0] / 1000.0) / 125.0)
        if pulse_us(sc, h0, m0) + STOP_WINDOW_US + 100 > t_stop + us:
            raise CaseError('line-down stop on channel %d: clock stop of %d us too short' % (c, us))
        # the line is back two frames after the clock: restart two frames later
        t_b = t_stop + us + 125.0 * 4
        m1 = math.ceil((t_b - sc.phase_ns[h0] / 1000.0) / 125.0)
        # events timed inside the stop (before frame f_down, or in it after the setup's)
        t_in = f_down + 0.6 if ld.get('bit') else f_down - 0.5
        steps = [{'hwy': h0, 'frame': m0, 't': t_in, 'actions': checks},
                 {'hwy': h0, 'frame': m1, 't': f_down + 4.1, 'actions': restart}]
        f_restart = f_down + 4
    tl.setup_start = False
    tl.running = False
    tl.sched, tl.out, tl.dry = [], [], []
    tl.queue = list(range(n))
    tl.free = 0
    tl.start(tl.cap[f_restart])
    sc.line_down_plans.append({'chan': c, 'steps': steps})
    sc.tx_not_before.setdefault(c, []).append([0, tl.cap[f_restart]])
    return f_down, []


def first_word_stop(sc, h, ld):
    """A clock that runs a few bits after rst_ni rises and stops before its first receive
    word (before bit ld['bit'] of frame 0): the lane's reset synchronizer releases two
    bit-clock edges after rst_ni is high (architecture.rst, Clocks, resets and crossings),
    so the lane is out of reset if at least three rising edges come after the release."""
    b = ld['bit']
    if ld['kind'] != 'clk_stop' or ld.get('at') != 'stop' or ld['frame'] != 0 or \
            not 0 < b < 32:
        raise CaseError('line-down bit: a clock stop before bit 1..31 of frame 0 (at stop)')
    bit_us = 125.0 / (8 * sc.S)
    release = reset_us(sc)
    edges = sum(1 for k in range(b) if sc.phase_ns[h] / 1000.0 + (k + 0.5) * bit_us > release)
    if edges < 3:
        raise CaseError('line-down bit: %d rising edges after rst_ni rises, the lane needs '
                        'three' % edges)


def apply(sc, timelines):
    """Expected transmit outcome of each line-down; the faults, receive
    substitution, highway events and program steps go into the scenario.
    Returns the events. Runs before the commands of tx_expect."""
    sc.line_down_plans = []
    sc.tx_cut = {}
    sc.tx_not_before = {}
    events = []
    hwys = {}
    for ld in sc.line_downs:
        c = ld['chan']
        tl = timelines.get(c)
        if tl is None:
            raise CaseError('line-down channel %d has no transmit frames' % c)
        h = sc.tx_hwy[c]
        # one per highway, or several stops or aborts in one clock stop
        key = (ld['kind'], ld.get('at'), ld['frame'], ld.get('us'), ld.get('bit'))
        if h in hwys and (hwys[h] != key or key[:2] != ('clk_stop', 'stop')):
            raise CaseError('one line-down per highway, or stops in the same clock stop')
        hwys[h] = key
        if ld.get('bit'):
            first_word_stop(sc, h, ld)
        alone(sc, c)
        at = ld.get('at')
        if at not in PARTS + ('stop',):
            raise CaseError('line-down at %s: one of %s or stop' % (at, ', '.join(PARTS)))
        plan = stop_while_down if at == 'stop' else cut_frame
        f_down, evs = plan(sc, tl, ld, lambda f: up_frame(sc, ld, f))
        f_up = up_frame(sc, ld, f_down)
        events += evs + fault(sc, ld, h, f_down, f_up)
        ld['down'] = (f_down, f_up)
    return events


def check_others(sc, timelines):
    """Other transmit channels of a line-down highway must not be in a frame
    while the line is down (their frames stay exact); two frames of margin for
    the timeline's estimated starts."""
    for ld in sc.line_downs:
        c = ld['chan']
        h = sc.tx_hwy[c]
        f_down, f_up = ld['down']
        for c2, tl2 in timelines.items():
            if c2 == c or sc.tx_hwy.get(c2) != h:
                continue
            cap = tl2.cap
            lo, hi = cap[max(0, f_down - 2)], cap[min(f_up + 2, len(cap) - 1)]
            for it in tl2.out:
                if it['s'] < hi and it['e'] > lo:
                    raise CaseError('line-down on highway %d: channel %d may be in frame %d '
                                    '(frame %d) while the line is down'
                                    % (h, c2, it['index'], frame_at(cap, it['s'])))
