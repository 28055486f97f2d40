# Host-memory scenarios beyond the steady stall: stall windows and what they leave certain,
# memory that software takes back (buffers, rings after a stop), DMA-status reads in the
# background and the slave latency bound.
from cases import CaseError, pulse_us
from expect import EV_CMD_DONE, OPS, DIRS, frame_at

DMA_STAT = 0x50000                  # RX_DSTAT, TX_DSTAT, TX_TAIL at + 16 * c
DSTAT_BUS_ERR = 1 << 17
RX_RING, RX_RING_SZ = 0x08, 0x0C    # channel configuration, + 32 * c
CHAN_CFG = 0x40000
# A frame in the pool before a window is written out within this time, and after a window the
# DMA catches up within it (a few transactions per channel; one line frame is ample).
DRAIN_US = 125.0
CATCHUP_US = 125.0
# Slave bound (architecture.rst, Registers and events, Slave): three clocks for a RAM-backed
# window, up to 64 while an engine holds the RAM port, one earlier RAM answer pending; 80 clocks.
SLAVE_BOUND = 80


def expand(sc, spec):
    """Case keys of this module into the scenario."""
    sc.stall_windows = [dict(w) for w in spec.get('stall_windows', [])]
    for w in sc.stall_windows:
        if not 0 <= w.get('hwy', 0) < sc.H or not 0 < w['frame'] < sc.nframes or \
                w.get('us', 0) <= 0:
            raise CaseError('stall window %s: hwy, frame inside the run, us > 0' % w)
    sc.reg_reads = spec.get('reg_reads')
    sc.slave_bound = spec.get('slave_bound')
    if sc.slave_bound is True:
        sc.slave_bound = SLAVE_BOUND
    sc.host_owner = bool(spec.get('host_owner', False))
    sc.rx_ring_move = bool(spec.get('rx_ring_move', False))
    if sc.rx_ring_move and not sc.host_owner:
        raise CaseError('rx_ring_move needs host_owner')


def window_us(sc, w):
    """(start, end) of a stall window in microseconds of simulation time."""
    t0 = pulse_us(sc, w.get('hwy', 0), w['frame']) + w.get('offset_us', 0.0)
    return t0, t0 + w['us']


def bit_us(sc, cap, h, index):
    f = frame_at(cap, index)
    frac = (index - cap[f]) / (cap[f + 1] - cap[f]) if f + 1 < len(cap) and \
        cap[f + 1] > cap[f] else 0.0
    return pulse_us(sc, h, f) + 125.0 * frac


def prog_outside_windows(sc):
    """Program lines that only read registers with literal values or clear IRQ_STATUS bits,
    away from every window: nothing of theirs waits in one."""
    spans = [window_us(sc, w) for w in sc.stall_windows]
    for item in sc.prog:
        t = pulse_us(sc, item.get('hwy', 0), item['frame'])
        if any(t0 - DRAIN_US <= t <= t1 + CATCHUP_US for t0, t1 in spans):
            return False
        for line in item['lines']:
            p = line.split()
            if '?' in p or 'prod' in p or not (p[0] == 'R' or p[:2] == ['W', 'IRQ_STATUS']):
                return False
    return True


def check_windows(sc, intents, timelines):
    """A window stalls every beat, so the pools neither fill nor drain during it. Certain only
    where it loses nothing: a receive region holds every frame that can be in it from
    DRAIN_US before a window to CATCHUP_US after it (data words and status word each), and
    no transmit frame can start before it is whole in its pool (architecture.rst, Transmit
    engine, Between frames: whole, or half the region; so fewer data words than half)."""
    if not sc.stall_windows:
        return
    # receive kicks only post CMD_DONE (nothing is parked): events that wait in the window
    if any(cmd['op'] != 'kick' or cmd.get('dir', 'rx') != 'rx' for cmd in sc.cmds) or \
            sc.underruns or sc.bus_errors or not prog_outside_windows(sc) or sc.refills or \
            sc.hw_reset or sc.line_downs or sc.clk_stops or sc.changes:
        raise CaseError('stall windows with commands other than receive kicks, holds, errors, '
                        'program lines near them, map changes or line events: not modelled')
    if sc.loss_accounting:
        return      # frames may be lost or cut there: the loss accounting checks them
    spans = [window_us(sc, w) for w in sc.stall_windows]
    for c, its in sorted(intents.items()):
        rx = sc.chans[c]['rx']
        cap, h = sc.rx_cap[c], sc.rx_hwy[c]
        region = 4 * rx['units']
        for t0, t1 in spans:
            words = 0
            for it in its:
                if it['want'] is None:
                    continue
                if bit_us(sc, cap, h, it['end']) >= t0 - DRAIN_US and \
                        bit_us(sc, cap, h, it['start']) <= t1 + CATCHUP_US:
                    octets = len(it['want'][1]) + (it['want'][2] > 0)
                    words += (octets + 3) // 4 + 1
            if words > region:
                raise CaseError('rx channel %d: %d pool words near the stall window at %.0f us, '
                                'region %d' % (c, words, t0, region))
    for c, tl in sorted(timelines.items()):
        half = 2 * tl.tx['units']
        for p in tl.tx['frames']:
            if (len(p) + 3) // 4 >= half:
                raise CaseError('tx channel %d: a frame of %d octets may start before it is '
                                'whole in its pool and underrun in a stall window' % (c, len(p)))


def reads_span_us(sc):
    r = sc.reg_reads
    t0 = pulse_us(sc, 0, r.get('from_frame', sc.lead))
    t1 = pulse_us(sc, 0, r.get('to_frame', sc.lead + sc.traffic))
    return t0, t1


def plusargs(sc):
    plus = []
    for w in sc.stall_windows:
        t0, _ = window_us(sc, w)
        lo, hi = w.get('ack', [sc.ack_min, sc.ack_max])
        plus.append('+stall_win=%.3f:%g:%g:%d:%d' % (t0, w['us'], w.get('stall', 1.0), lo, hi))
    if sc.reg_reads:
        t0, t1 = reads_span_us(sc)
        lo, hi = sc.reg_reads.get('gap', [10, 200])
        plus.append('+reg_reads=%.3f:%.3f:%d:%d' % (t0, t1, lo, hi))
    if sc.slave_bound:
        # from the first traffic frame: the setup's accesses wait for the reset sweep
        plus.append('+slave_bound=%d:%.3f' % (sc.slave_bound, pulse_us(sc, 0, sc.lead)))
    if sc.host_owner:
        plus.append('+own_check=1')
    return plus


def certain_takes(g):
    """Descriptors returned for certain: receive statuses and transmit write-backs."""
    n = sum(len(es) for epochs in g.rings.values() for es in epochs)
    return n + sum(1 for tl in g.timelines.values() for it in tl.out if it['wb'])


def prog_counts(g):
    """(K lines armed on an event, K lines at once, U lines) in the program."""
    armed = sum(1 for x in g.prog if x.startswith('K ') and len(x.split()) == 8)
    now = sum(1 for x in g.prog if x.startswith('K ') and len(x.split()) == 3)
    until = sum(1 for x in g.prog if x.startswith('U '))
    return armed, now, until


def reads_min(sc):
    """Background reads that must be answered: the span over the longest gap plus the bound."""
    t0, t1 = reads_span_us(sc)
    lo, hi = sc.reg_reads.get('gap', [10, 200])
    return int(80 * (t1 - t0) / (hi + (sc.slave_bound or SLAVE_BOUND) + 2))


def targets(g):
    sc = g.sc
    t = {}
    if sc.stall_windows:
        t['stall_windows'] = '==%d' % len(sc.stall_windows)
    if sc.reg_reads:
        t['reg_reads'] = '>=%d' % reads_min(sc)
    if sc.slave_bound:
        t['slave_lat_max'] = '<=%d' % sc.slave_bound
        t['slave_wait_max'] = '<=%d' % sc.slave_bound
    armed, now, until = prog_counts(g)
    if sc.host_owner:
        t['own_violations'] = '==0'
        t['own_takes'] = '>=%d' % (certain_takes(g) + now)
        t['own_rules_fired'] = '==%d' % armed
        t['own_rules_armed'] = '==0'
    if until:
        t['until_lines'] = '==%d' % until
        t['until_reads'] = '>=%d' % until
    return t


def ideal_figures(g):
    """Figures of an ideal device, for the self-test's emulation."""
    sc = g.sc
    armed, now, until = prog_counts(g)
    figs = {'slave_lat_max': 3, 'slave_wait_max': 4, 'stall_windows': len(sc.stall_windows),
            'own_violations': 0, 'own_takes': certain_takes(g) + now + armed,
            'own_rules_fired': armed, 'own_rules_armed': 0, 'until_lines': until,
            'until_reads': 3 * until}
    if sc.reg_reads:
        figs['reg_reads'] = 2 * reads_min(sc)
    return figs


# --- receive rings moved at a stop (rx_ring_move) -----------------------------------------

def alloc_rings(sc, mem, rx_plan, rings):
    """A ring per epoch: the setup's, then one for each restart after a stop and a reset. The
    harness dumps the last (+ring) and monitors the others (+ring_alt)."""
    if not sc.rx_ring_move:
        return
    for c, p in sorted(rx_plan.items()):
        p['rings'] = [p['ring']] + [mem.alloc(8 << p['log2'], 8) for _ in p['bufs'][1:]]
        rings[(c, 'rx')] = (p['rings'][-1], p['log2'])


def alt_ring_plusargs(sc, rx_plan):
    return ['+ring_alt%dr=%08x:%d' % (c, r, p['log2'])
            for c, p in sorted(rx_plan.items()) for r in p.get('rings', [])[:-1]]


def epoch_ranges(sc, p, epoch):
    """[lo, hi) of an epoch's ring and of its buffers (allocated in one block)."""
    ring = p['rings'][epoch]
    out = [(ring, ring + (8 << p['log2']))]
    bufs = p['bufs'][epoch]
    if bufs:
        out.append((min(bufs), max(bufs) + p['buf_size']))
    return out


def setup_lines(sc, rx_plan):
    """The rings and buffers of later epochs are not the block's until their start."""
    lines = []
    if not sc.rx_ring_move:
        return lines
    for c, p in sorted(rx_plan.items()):
        p['chan'] = c
        p['buf_size'] = sc.chans[c]['rx']['buf_size']
        for e in range(1, len(p['rings'])):
            lines += ['K %08x %08x' % r for r in epoch_ranges(sc, p, e)]
    return lines


def stop_lines(sc, p, c, epoch, n):
    """Before a receive stop: take the epoch's ring and buffers back at its n-th CMD_DONE."""
    info = OPS['stop']
    return ['K %08x %08x %d %d %d %04x %d' % (lo, hi, EV_CMD_DONE, DIRS['rx'], c, info, n)
            for lo, hi in epoch_ranges(sc, p, epoch)]


def stop_done_line(c, n):
    """The n-th receive stop of channel c has posted its CMD_DONE."""
    return 'V %d %d %d %04x %d 100' % (EV_CMD_DONE, DIRS['rx'], c, OPS['stop'], n)


def ring_lines(p, c, epoch):
    """The epoch's ring into the channel's configuration, while it is stopped (registers.rst:
    a direction's configuration only while stopped, then reset and start)."""
    base = CHAN_CFG + 32 * c
    return ['W %05x %08x' % (base + RX_RING, p['rings'][epoch]),
            'W %05x %08x' % (base + RX_RING_SZ, p['log2'])]


def start_lines(sc, p, epoch):
    """At the start after a move: software gives the new ring and its buffers."""
    return ['G %08x %08x' % r for r in epoch_ranges(sc, p, epoch)]


def until_line(c, d, info, n, us=500):
    """Read that direction's DSTAT back to back until the n-th CMD_DONE with this INFO; no ERR
    is given, so BUS_ERR reads 0 every time (registers.rst, Channel DMA status)."""
    return 'U %05x %08x %08x %d %d %d %04x %d %d' % (DMA_STAT + 16 * c + 4 * DIRS[d], 0,
                                                     DSTAT_BUS_ERR, EV_CMD_DONE, DIRS[d], c,
                                                     info, n, us)
