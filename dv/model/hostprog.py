# Host program (stim/prog.txt) and plusargs: host memory layout, register
# programming per registers.rst, timed map changes and commands, and the
# event-queue model that fills in expected register reads.
import math

import enable
import hostmem
from cases import CaseError, pulse_us, reset_us
from expect import OPS, DIRS, EV_CMD_DONE, EV_LOA, EV_CLK_LOSS, EV_TXF_UFL, EV_MAP_SWAPPED, \
    EV_OVERFLOW, clk_loss_loa, setup_events, hold_window, frame_at

REG = {'ID': 0x000, 'VERSION': 0x004, 'CAPS': 0x008, 'CTRL': 0x00C, 'STATUS': 0x010,
       'CMD': 0x014, 'MAP_SWAP': 0x018, 'MAP_BUSY': 0x01C, 'HWY_STATUS': 0x020,
       'HWY_ERR': 0x024, 'MAP_WR_ERR': 0x028, 'EQ_BASE': 0x030, 'EQ_SIZE': 0x034,
       'EQ_PROD': 0x038, 'EQ_CONS': 0x03C, 'EQ_LOST': 0x040, 'IRQ_STATUS': 0x044,
       'IRQ_ENABLE': 0x048, 'COAL_COUNT': 0x04C, 'COAL_TIME': 0x050}
EVQ_REGS = ('EQ_PROD', 'EQ_CONS', 'EQ_LOST', 'IRQ_STATUS', 'IRQ_ENABLE', 'COAL_COUNT',
            'COAL_TIME', 'CTRL', 'EQ_BASE', 'EQ_SIZE')
CTRL_ENABLE, CTRL_EQ_EN = 1, 2          # registers.rst, CTRL.EQ_EN: CTRL.EQ_EN, bit 1
ID_VALUE = 0x4D444843
RX_MAP, TX_MAP = 0x10000, 0x14000             # shadow windows
CHAN_CFG = 0x40000
DMA_STAT = 0x50000                            # RX_DSTAT, TX_DSTAT, TX_TAIL at + 16 * c
TX_TAIL = 8
DSTAT_BUS_ERR = 1 << 17
RX_CFG, RX_POOL, RX_RING, RX_RING_SZ, TX_CFG, TX_POOL, TX_RING, TX_RING_SZ = range(0, 32, 4)
OWN = 1 << 31
MEM_BASE = 0x00010000
MEM_LIMIT = 0x04000000


def cmd_word(op, d, chan):
    return OPS[op] | (DIRS[d] << 8) | (chan << 16)


def map_entry(chan, mask):
    return chan | (mask << 16) | (1 << 31)


class HostMemory:
    def __init__(self):
        self.next = MEM_BASE

    def alloc(self, nbytes, align=8):
        self.next = (self.next + align - 1) & ~(align - 1)
        a = self.next
        self.next += max(nbytes, 4)
        if self.next > MEM_LIMIT:
            raise CaseError('host memory beyond 0x%x' % MEM_LIMIT)
        return a


def words_of(data):
    """Little-endian words: octet n in lane n mod 4."""
    out = []
    for i in range(0, len(data), 4):
        out.append(int.from_bytes(bytes(data[i:i + 4]).ljust(4, b'\0'), 'little'))
    return out


def ring_log2(n):
    return max(1, math.ceil(math.log2(max(n, 2))))


class Program:
    def __init__(self):
        self.lines = []

    def w(self, addr, data):
        self.lines.append('W %05x %08x' % (addr, data & 0xFFFFFFFF))

    def r(self, addr, data, mask=0xFFFFFFFF):
        self.lines.append('R %05x %08x %08x' % (addr, data & 0xFFFFFFFF, mask))

    def poll(self, addr, data, mask, us):
        """Read until the value matches under mask; the harness fails after us."""
        self.lines.append('P %05x %08x %08x %d' % (addr, data & 0xFFFFFFFF, mask, us))

    def m(self, addr, data):
        self.lines.append('M %08x %08x' % (addr, data & 0xFFFFFFFF))

    def m_block(self, addr, words):
        for i, v in enumerate(words):
            self.m(addr + 4 * i, v)


def rx_ring_lines(prog, p, size, epoch, first=0, count=None):
    """Receive ring entries [first, count) owned with their buffers; a full
    rewrite (first = 0) also zeroes the entries not given."""
    bufs = p['bufs'][epoch]
    n = len(bufs) if count is None else min(count, len(bufs))
    for i in range(first, 1 << p['log2']):
        if i < n:
            prog.m(p['ring'] + 8 * i, bufs[i])
            prog.m(p['ring'] + 8 * i + 4, size | OWN)
        elif first == 0:
            prog.m(p['ring'] + 8 * i, 0)
            prog.m(p['ring'] + 8 * i + 4, 0)


def tx_ring_lines(prog, p, epoch):
    """Transmit ring with every frame owned (with a host ring, the first tx_given), then
    the frames themselves."""
    bufs = p['bufs'][epoch]
    given = min(len(bufs), p['given'] or len(bufs))
    for i in range(1 << p['log2']):
        if i < given:
            addr, payload = bufs[i]
            prog.m(p['ring'] + 8 * i, addr)
            prog.m(p['ring'] + 8 * i + 4, len(payload) | OWN)
        else:
            prog.m(p['ring'] + 8 * i, 0)
            prog.m(p['ring'] + 8 * i + 4, 0)
    for addr, payload in bufs:
        prog.m_block(addr, words_of(payload))


def tx_rearm_lines(prog, p):
    """The frames software gives to returned descriptors, in ring order: their buffers now,
    and one A line per frame (the harness writes the descriptor once it reads OWN = 0)."""
    size = 1 << p['log2']
    for j, (addr, payload) in enumerate(p['rearm']):
        prog.m_block(addr, words_of(payload))
        prog.lines.append('A %08x %08x %08x' % (p['ring'] + 8 * (j % size), addr,
                                                len(payload) | OWN))


def plan_memory(sc, mem, rx_rings, tx_timelines):
    """Rings and buffers per channel and ring epoch (a reset starts one)."""
    rings = {}
    rx_plan = {}
    for c, o in sorted(sc.chans.items()):
        rx = o['rx']
        if rx is None or c not in sc.rx_cap:
            continue
        counts = [len(e) for e in rx_rings.get(c, [[]])]
        errs = [b for b in sc.bus_errors if b['dir'] == 'rx' and b['chan'] == c
                and not b['rule']]
        if errs:
            counts[0] = errs[0]['frame'] + 1     # the failing descriptor is given too
        counts[0] = max(counts[0], sc.rx_ring_need.get(c, 0))
        # spare: owned descriptors beyond the expected frames, so the ring never runs dry
        counts = [n + rx['spare'] for n in counts]
        log2 = ring_log2(sc.ring or sc.rx_lap.get(c) or max(counts))
        if log2 > 12:
            raise CaseError('receive ring of channel %d too long' % c)
        ring = mem.alloc(8 << log2, 8)
        rings[(c, 'rx')] = (ring, log2)
        rx_plan[c] = {'ring': ring, 'log2': log2, 'limit': rx['desc_limit'],
                      'bufs': [[mem.alloc(rx['buf_size'], 4) for _ in range(n)]
                               for n in counts]}
    tx_plan = {}
    for c, tl in sorted(tx_timelines.items()):
        lists = [list(tl.tx['frames'])] + [cmd.get('frames_bytes', []) for cmd in sc.cmds
                                           if cmd['chan'] == c and cmd.get('dir') == 'tx'
                                           and cmd['op'] == 'reset']
        # ring_size: descriptors beyond the frames, so the ring parks on one not owned
        log2 = ring_log2(sc.ring or max([len(r) for r in lists] + [tl.tx.get('ring_size') or 0]))
        if log2 > 12:
            raise CaseError('transmit ring of channel %d too long' % c)
        rearm = tl.tx['rearm_frames']
        if rearm and (len(lists) > 1 or sc.hw_reset or len(lists[0]) != 1 << log2):
            raise CaseError('tx channel %d: re-armed descriptors need a full ring (2^k frames) '
                            'and no reset' % c)
        ring = mem.alloc(8 << log2, 8)
        rings[(c, 'tx')] = (ring, log2)
        tx_plan[c] = {'ring': ring, 'log2': log2, 'given': sc.tx_given if sc.ring else None,
                      'bufs': [[(mem.alloc(len(p), 4), p) for p in frames] for frames in lists],
                      'rearm': [(mem.alloc(len(p), 4), p) for p in rearm]}
    hostmem.alloc_rings(sc, mem, rx_plan, rings)
    return rings, rx_plan, tx_plan


def host_feed(sc, rx_plan, tx_plan):
    """Descriptors the host service gives as earlier ones return (a host ring that
    holds fewer than the channel's frames): (dir, chan, n, word 0, word 1) in order, the
    n-th descriptor of the channel going to ring entry n mod ring."""
    feed = []
    if sc.service_cycles and (sc.hw_reset or sc.prog):
        raise CaseError('the host service with rst_ni pulses or program lines: not modelled')
    if not sc.ring:
        return feed
    if sc.cmds or sc.refills or sc.bus_errors or sc.event_errors or sc.underruns or \
            sc.line_downs or sc.hw_reset or sc.changes:
        raise CaseError('a host ring with commands, refills, errors, underruns, line-downs, '
                        'resets or map changes: not modelled')
    for c, p in sorted(rx_plan.items()):
        if p['limit'] is not None:
            raise CaseError('a host ring with desc_limit: not modelled')
        size = sc.chans[c]['rx']['buf_size']
        feed += [('r', c, n, a, size | OWN) for n, a in enumerate(p['bufs'][0]) if n >= sc.ring]
    for c, p in sorted(tx_plan.items()):
        feed += [('t', c, n, a, len(data) | OWN) for n, (a, data) in enumerate(p['bufs'][0])
                 if n >= p['given']]
    if feed and not sc.service_cycles:
        raise CaseError('a host ring shorter than the frames needs service_cycles')
    return feed


INIT_WAIT_US = 200      # reset sweep of the context RAMs
SWAP_WAIT_US = 400      # a swap waits for its highway's next frame, then copies
KICK_WAIT_US = 200      # a start held behind a reset: the reset quiesces the channel's DMA
# No event can come before this many microseconds after reset: the first is the
# first alignment, a pulse and then a whole good frame after the lanes leave reset.
FIRST_EVENT_US = 100.0


def sweep_us(sc):
    """Reset sweep, 2 * H * S cycles at 80 MHz (architecture, Clocks, resets)."""
    return 2 * sc.H * sc.S / 80.0


def setup(sc, prog, eq_base, eq_size, rx_plan, tx_plan, tx_timelines, events):
    S = sc.S
    bring = sc.bringup
    if bring:
        # bring-up sequence of the registers.rst, Bring-up
        prog.lines.append('# bring-up (%s): wait for the reset sweep' % bring['order'])
        prog.poll(REG['STATUS'], 0, 1, INIT_WAIT_US)
    prog.lines.append('# identity, then the event queue (then EQ_EN) before anything can post')
    prog.r(REG['ID'], ID_VALUE)
    prog.r(REG['CAPS'], sc.H | (S // 4) << 8 | sc.C << 16)
    event_queue_on(sc, prog, eq_base, eq_size, bring and bring['order'] == 'enable_first')
    # registers.rst, CTRL.EQ_EN: no event is written before it, so it follows the queue's
    # setup at once, before the first event can come
    eq_en_at = (sweep_us(sc) if bring else 0.0) + line_cost(x for x in prog.lines if x[:2] != 'P ')
    if eq_en_at > FIRST_EVENT_US:
        raise CaseError('CTRL.EQ_EN at about %.0f us: events could come before it' % eq_en_at)
    prog.lines.append('# descriptor rings and transmit frames')
    for c, p in sorted(rx_plan.items()):
        rx_ring_lines(prog, p, sc.chans[c]['rx']['buf_size'], 0, 0, p['limit'])
        if c in sc.rx_lap:
            # the second lap's buffers, given as the descriptors return
            size = sc.chans[c]['rx']['buf_size']
            for j, addr in enumerate(p['bufs'][0][sc.rx_lap[c]:]):
                prog.lines.append('A %08x %08x %08x' % (p['ring'] + 8 * j, addr, size | OWN))
    for c, p in sorted(tx_plan.items()):
        tx_ring_lines(prog, p, 0)
        tx_rearm_lines(prog, p)
    prog.lines.extend(hostmem.setup_lines(sc, rx_plan))
    prog.lines.append('# channel configuration')
    channel_config(sc, prog, rx_plan, tx_plan)
    prog.lines.append('# initial map into the shadow copies, then swap')
    swaps, swap_word = initial_map(sc, prog)
    prog.w(REG['MAP_SWAP'], swap_word)
    if bring:
        prog.poll(REG['MAP_BUSY'], 0, 0xFFFFFFFF, SWAP_WAIT_US)
    else:
        prog.w(REG['CTRL'], CTRL_EQ_EN | CTRL_ENABLE)
    prog.lines.append('# reset and start the channels')
    cmds = channel_starts(rx_plan, tx_plan, tx_timelines)
    kicks = [x for x in cmds if x[0] == 'kick']
    cmds = [x for x in cmds if x[0] != 'kick']
    for op, d, c in cmds:
        prog.w(REG['CMD'], cmd_word(op, d, c))
    # architecture.rst, Commands: a kick is never held, so it waits until the start (held
    # behind the reset) is done; a kick that came first would be lost with the reset's state
    for op, d, c in kicks:
        prog.lines.append('V %d 1 %d %04x 1 %d' % (EV_CMD_DONE, c, OPS['start'], KICK_WAIT_US))
        prog.w(REG['CMD'], cmd_word(op, d, c))
    cmds += kicks
    if bring and bring['order'] == 'enable_last':
        prog.w(REG['CTRL'], CTRL_EQ_EN | CTRL_ENABLE)
    events.extend(setup_events(sc, swaps, [(OPS[op], DIRS[d], c) for op, d, c in cmds]))


def event_queue_on(sc, prog, eq_base, eq_size, enable_first):
    """EQ_BASE, EQ_SIZE, the bring-up's coalescing and IRQ_ENABLE, then CTRL.EQ_EN
    (no event is written before it), with ENABLE for enable_first."""
    bring = sc.bringup
    prog.w(REG['EQ_BASE'], eq_base)
    prog.w(REG['EQ_SIZE'], eq_size)
    if bring:
        prog.w(REG['COAL_COUNT'], bring['coal_count'])
        prog.w(REG['COAL_TIME'], bring['coal_time'])
        prog.w(REG['IRQ_ENABLE'], bring['irq_enable'])
    ctrl = CTRL_EQ_EN | (CTRL_ENABLE if enable_first else 0)
    prog.w(REG['CTRL'], ctrl)
    if bring:
        prog.r(REG['CTRL'], ctrl, CTRL_ENABLE | CTRL_EQ_EN)


def channel_config(sc, prog, rx_plan, tx_plan):
    for c, o in sorted(sc.chans.items()):
        base = CHAN_CFG + 32 * c
        rx, tx = o['rx'], o['tx']
        if c in rx_plan:
            prog.w(base + RX_CFG, (rx['fcs'] == 32) | rx['frame_ev'] << 1 |
                   (rx['max_len'] & 0x3FFF) << 16)
            prog.w(base + RX_POOL, rx['base'] | rx['units'] << 10 | rx['thresh'] << 22)
            prog.w(base + RX_RING, rx_plan[c]['ring'])
            prog.w(base + RX_RING_SZ, rx_plan[c]['log2'])
        if c in tx_plan:
            prog.w(base + TX_CFG, (tx['fcs'] == 32) | tx['frame_ev'] << 1 |
                   (tx['idle'] == 'ones') << 2 | (tx['min_flags'] & 0xF) << 4)
            prog.w(base + TX_POOL, tx['base'] | tx['units'] << 10 | tx['thresh'] << 22)
            prog.w(base + TX_RING, tx_plan[c]['ring'])
            prog.w(base + TX_RING_SZ, tx_plan[c]['log2'])


def initial_map(sc, prog):
    """Frame 0's map into the shadow copies; returns the swaps and the MAP_SWAP word."""
    S = sc.S
    swaps = []
    swap_word = 0
    for d, tl, win in (('rx', sc.rx_map, RX_MAP), ('tx', sc.tx_map, TX_MAP)):
        for h in range(sc.H):
            used = False
            for s, e in enumerate(tl.table(h, 0)):
                if e:
                    prog.w(win + 4 * (h * S + s), map_entry(*e))
                    used = True
            if used or sc.swap_all:
                swaps.append((h, DIRS[d]))
                swap_word |= 1 << (h + 16 * DIRS[d])
    return swaps, swap_word


def channel_starts(rx_plan, tx_plan, tx_timelines, every=False):
    """Reset and start of every channel, each direction (transmit: those started in the
    setup, or every one; a start is followed by a kick)."""
    cmds = []
    for c in sorted(rx_plan):
        cmds += [('reset', 'rx', c), ('start', 'rx', c)]
    kicks = []
    for c in sorted(tx_plan):
        cmds.append(('reset', 'tx', c))
        if every or tx_timelines[c].setup_start:
            cmds += [('start', 'tx', c), ('kick', 'tx', c)]
    return cmds


class Groups:
    """Program lines waiting for one highway's frame pulse."""

    def __init__(self):
        self.groups = {}

    def at(self, h, f):
        g = self.groups.get((h, f))
        if g is None:
            g = {'h': h, 'f': f, 'settle': False, 'lines': [], 'order': len(self.groups)}
            self.groups[(h, f)] = g
        return g


def map_changes(sc, groups, events):
    """A change from frame f: wait for pulse f-1, settle past that frame's
    first receive word and the last shadow copy, write the differing shadow
    entries, request the swap."""
    S = sc.S
    by_hf = {}
    for f, h, d in sc.changes:
        by_hf.setdefault((h, f), set()).add(d)
    probe_done = False
    for (h, f), dirs in sorted(by_hf.items(), key=lambda x: (x[0][1], x[0][0])):
        g = groups.at(h, f - 1)
        g['settle'] = True
        word = 0
        probe = None
        for d in ('rx', 'tx'):
            if d not in dirs:
                continue
            tl, win = (sc.rx_map, RX_MAP) if d == 'rx' else (sc.tx_map, TX_MAP)
            old, new = tl.table(h, f - 1), tl.table(h, f)
            for s in range(S):
                if old[s] != new[s]:
                    val = map_entry(*new[s]) if new[s] else 0
                    g['lines'].append('W %05x %08x' % (win + 4 * (h * S + s), val))
                    probe = (win + 4 * (h * S + s), val)
            word |= 1 << (h + 16 * DIRS[d])
            events.append((7, DIRS[d], h, 0, f + 0.1))
        g['lines'].append('W %05x %08x' % (REG['MAP_SWAP'], word))
        if sc.map_busy_probe and not probe_done and probe:
            # the same write again, refused while the swap is pending
            g['lines'].append('WE %05x %08x' % probe)
            probe_done = True


def tx_spread(sc, groups, tx_timelines, events, setup_us):
    """Case key tx_spread: at frame f the transmit channel's slots on every other highway
    get its entry too, with one MAP_SWAP of those highways, settled as a map change. Its
    frames have all been sent by then, even if they start only at the end of the setup."""
    sp = sc.tx_spread
    if not sp:
        return
    c, f = sp['chan'], sp['frame']
    o = sc.chans[c]
    tl = tx_timelines.get(c)
    late = math.ceil(setup_us / 125.0) + 2
    if tl is None or not tl.out or tl.sched or \
            frame_at(tl.cap, tl.out[-1]['e']) + late >= f - 1:
        raise CaseError('tx_spread: channel %d needs frames that end before frame %d' % (c, f))
    g = groups.at(o['hwy'], f - 1)
    g['settle'] = True
    word = 0
    for h in range(sc.H):
        if h == o['hwy']:
            continue
        for s, mask in o['tx_slots']:
            g['lines'].append('W %05x %08x' % (TX_MAP + 4 * (h * sc.S + s), map_entry(c, mask)))
        word |= 1 << (h + 16)
        events.append((EV_MAP_SWAPPED, 1, h, 0, f + 0.1))
    g['lines'].append('W %05x %08x' % (REG['MAP_SWAP'], word))


def commands(sc, groups, rx_plan, tx_plan, tx_timelines, events):
    """Timed commands with their CMD_DONE events. INFO = OP | RESULT << 4 (architecture.rst, Commands),
    RESULT as the receive and transmit models found it (0, 1 or 2, or the values
    allowed). A V line waits for a command's CMD_DONE where the case asks
    (within_us) and before the kick of a start that may be held: a kick is never
    held (architecture.rst, Commands), so it follows the start's CMD_DONE."""
    waits = []

    def command(g, op, d, c, f, res=0, t=None):
        g['lines'].append('W %05x %08x' % (REG['CMD'], cmd_word(op, d, c)))
        info = tuple(OPS[op] | r << 4 for r in res) if isinstance(res, tuple) else \
            OPS[op] | res << 4
        events.append((EV_CMD_DONE, DIRS[d], c, info, f + 0.1 if t is None else t))
        return info

    def later(g, k, fmt, at=None):
        # a line on CMD_DONE event k, filled in below, when every CMD_DONE expected before it
        # is known: fmt(event, n) with n its count of such events since the start
        at = len(g['lines']) if at is None else at
        for w in waits:
            if w[0] is g and w[1] >= at:
                raise CaseError('program line placed before a pending one')
        waits.append((g, at, k, fmt))
        g['lines'].insert(at, None)

    def wait_done(g, d, c, us):
        later(g, len(events) - 1, lambda ev, n: 'V %d %d %d %04x %d %d'
              % (EV_CMD_DONE, ev[1], ev[2], ev[3], n, us))

    for c, tl in sorted(tx_timelines.items()):
        sf = tl.tx['start_frame']
        if sf is not None:
            g = groups.at(sc.chans[c]['hwy'], sf)
            command(g, 'start', 'tx', c, sf)
            command(g, 'kick', 'tx', c, sf)
    epochs = {}
    pending = {}
    moves = {}      # rx_ring_move: per channel its stop's CMD_DONE event and completion
    for cmd in sc.cmds:
        if cmd.get('hw'):
            continue                        # the restart after rst_ni (restart) does these
        c, d, op, f = cmd['chan'], cmd.get('dir', 'rx'), cmd['op'], cmd['frame']
        hwy = sc.chans[c]['hwy']
        # on: written at another highway's pulse while this one's clock is stopped
        g = groups.at(cmd['on']['hwy'], cmd['on']['frame']) if 'on' in cmd else groups.at(hwy, f)
        moved = sc.rx_ring_move and d == 'rx'
        if moved and op == 'reset':
            # the stop before it has completed: a new ring, then the reset (hostmem)
            if moves.get(c) is None:
                raise CaseError('rx_ring_move: reset of channel %d without a stop before it' % c)
            k_stop, done_f = moves.pop(c)
            if done_f is None or f < done_f + 1:
                raise CaseError('rx_ring_move: reset of channel %d before its stop is done' % c)
            later(g, k_stop, lambda ev, n, cc=c: hostmem.stop_done_line(cc, n))
            g['lines'].extend(hostmem.ring_lines(rx_plan[c], c, epochs.get((c, d), 0) + 1))
        if op == 'start' and (c, d) in pending:
            # after a reset software sets the ring up again, from index 0
            sub = Program()
            if d == 'rx':
                e = pending.pop((c, d))
                p = dict(rx_plan[c], ring=rx_plan[c]['rings'][e]) if moved else rx_plan[c]
                if moved:
                    sub.lines += hostmem.start_lines(sc, p, e)
                rx_ring_lines(sub, p, sc.chans[c]['rx']['buf_size'], e)
            else:
                tx_ring_lines(sub, tx_plan[c], pending.pop((c, d)))
            g['lines'].extend(sub.lines)
        res = cmd.get('result', 0)
        at_cmd = len(g['lines'])
        info = command(g, op, d, c, f, res, cmd.get('ev_t'))
        if moved and op == 'stop':
            # the ring and buffers are software's again at this stop's CMD_DONE
            if res != 0:
                raise CaseError('rx_ring_move: stop of channel %d with RESULT %s' % (c, res))
            e = epochs.get((c, d), 0)
            for i in range(len(hostmem.epoch_ranges(sc, rx_plan[c], e))):
                later(g, len(events) - 1, lambda ev, n, cc=c, ee=e, ii=i:
                      hostmem.stop_lines(sc, rx_plan[cc], cc, ee, n)[ii], at_cmd + i)
            moves[c] = (len(events) - 1, cmd.get('done_f'))
        if cmd.get('dstat_until_done'):
            # read DSTAT back to back until this command's CMD_DONE (hostmem.until_line)
            if isinstance(info, tuple) or res == 2:
                raise CaseError('dstat_until_done on a command whose outcome is open or refused')
            later(g, len(events) - 1, lambda ev, n, dd=d: hostmem.until_line(ev[2], dd, ev[3], n))
        if cmd.get('within_us'):
            if isinstance(info, tuple) or res == 2:
                raise CaseError('within_us on a command whose outcome is open or refused')
            wait_done(g, d, c, cmd['within_us'])
            if cmd.get('ring_check'):
                if d != 'tx' or op != 'abort':
                    raise CaseError('ring_check after a transmit abort only')
                g['lines'].extend(tx_ring_state(c, tx_plan[c], epochs.get((c, d), 0),
                                                cmd['tail_after']))
        if d == 'tx' and op == 'start' and cmd.get('kick', True) and res != 2:
            if cmd.get('held'):
                # held behind a stop: kick after the stop's end, if the start ran
                if 'kick_frame' in cmd:
                    kf = cmd['kick_frame']
                    command(groups.at(hwy, kf), 'kick', d, c, kf)
            else:
                if cmd.get('kick_wait') and not isinstance(info, tuple) and \
                        not cmd.get('within_us'):
                    wait_done(g, d, c, KICK_WAIT_US)
                command(g, 'kick', d, c, f)
        if op == 'reset':
            epochs[(c, d)] = epochs.get((c, d), 0) + 1
            pending[(c, d)] = epochs[(c, d)]
    if pending:
        raise CaseError('reset without a later start: %s' % sorted(pending))
    for rf in sc.refills:
        c = rf['chan']
        p = rx_plan[c]
        g = groups.at(sc.chans[c]['hwy'], rf['frame'])
        sub = Program()
        rx_ring_lines(sub, p, sc.chans[c]['rx']['buf_size'], 0, p['limit'])
        g['lines'].extend(sub.lines)
        command(g, 'kick', 'rx', c, rf['frame'])
    # V <type> <dir> <chan> <info> <n> <us>: n counts every such CMD_DONE since the
    # start, so the ones expected before this one (CMD_DONE come in command order)
    for g, i, k, fmt in waits:
        ev = events[k]
        same = [e for j, e in enumerate(events) if e[0] == EV_CMD_DONE and e[1:3] == ev[1:3]
                and (e[4], j) <= (ev[4], k)]
        if any(isinstance(e[3], tuple) and ev[3] in e[3] for e in same):
            raise CaseError('CMD_DONE wait on channel %d: an earlier one may carry the same '
                            'INFO' % ev[2])
        n = sum(1 for e in same if e[3] == ev[3])
        g['lines'][i] = fmt(ev, n)


def tx_ring_state(c, p, epoch, tail):
    """Checks of a transmit ring once an abort's CMD_DONE is in (architecture.rst, Commands:
    the DMA has written back the sent frames and rewound the head to the tail): TX_TAIL and
    TX_DSTAT.HEAD at the tail, the descriptors before it returned (OWN = 0), the later frames'
    still owned."""
    size = 1 << p['log2']
    lines = ['R %05x %08x 00000fff' % (DMA_STAT + 16 * c + TX_TAIL, tail % size),
             'R %05x %08x 00000fff' % (DMA_STAT + 16 * c + 4, tail % size)]
    for i in range(len(p['bufs'][epoch])):
        lines.append('C %08x %08x %08x' % (p['ring'] + 8 * i + 4, OWN if i >= tail else 0, OWN))
    return lines


def line_down_program(sc, groups, tx_plan, events):
    """Steps of the line-down plans (linedown.py) on a highway's frame pulses:
    transmit commands, waits, and checks of the state a stop leaves."""
    for plan in sc.line_down_plans:
        c = plan['chan']
        p = tx_plan[c]
        for step in plan['steps']:
            g = groups.at(step['hwy'], step['frame'])
            t = step['t']
            for act in step['actions']:
                if act[0] == 'cmd':
                    g['lines'].append('W %05x %08x' % (REG['CMD'], cmd_word(act[1], 'tx', c)))
                    events.append((EV_CMD_DONE, 1, c, OPS[act[1]], t))
                    t += 0.01
                elif act[0] == 'wait_us':
                    g['lines'].append('T %d' % act[1])
                elif act[0] == 'not_aligned':
                    g['lines'].append('R %05x 00000000 %08x' % (REG['HWY_STATUS'], 1 << act[1]))
                elif act[0] == 'done_within':
                    g['lines'].append('V %d 1 %d %04x %d %d' % (EV_CMD_DONE, c, OPS[act[1]],
                                                                 act[2], act[3]))
                elif act[0] == 'tx_tail':
                    g['lines'].append('R %05x %08x 00000fff' % (DMA_STAT + 16 * c + TX_TAIL,
                                                                act[1]))
                elif act[0] == 'ring_state':
                    g['lines'].extend(tx_ring_state(c, p, 0, act[1]))
                elif act[0] == 'owned':
                    for i in range(len(p['bufs'][0])):
                        g['lines'].append('C %08x %08x %08x' % (p['ring'] + 8 * i + 4, OWN, OWN))
                else:
                    raise CaseError('line-down step %s' % (act,))


def event_hwy(sc, ev):
    """Highway whose frames an expected event's time counts (None: no highway)."""
    t, d, c = ev[0], ev[1], ev[2]
    if t in (EV_LOA, EV_CLK_LOSS, EV_TXF_UFL, EV_MAP_SWAPPED):
        return c
    if t == EV_OVERFLOW:
        return None
    return (sc.rx_hwy if d == 0 else sc.tx_hwy).get(c, sc.chans[c]['hwy'])


def restart(sc, groups, eq_base, eq_size, rx_plan, tx_plan, tx_timelines, events):
    """rst_ni pulsed in mid-traffic (case key hw_reset), framers running, then the
    bring-up from scratch (registers.rst, Bring-up): wait INIT_BUSY = 0; event
    queue, coalescing and IRQ_ENABLE as the setup had them, CTRL.EQ_EN = 1 (with
    ENABLE for enable_first); rings; channel configuration; maps and MAP_SWAP,
    wait MAP_BUSY = 0 (a highway without a clock swaps on the down-lane stream);
    reset and start of every channel, each direction; CTRL.ENABLE = 1. Queue,
    rings and buffers go to the same addresses, so the queue holds only events
    since the restart: the expected events before the reset are dropped and the
    bring-up's are added."""
    hr = sc.hw_reset
    h0 = hr.get('hwy', 0)
    prog = Program()
    prog.lines.append('# rst_ni pulse in mid-traffic, then the bring-up from scratch')
    prog.lines.append('T %g' % hr.get('offset_us', 40))
    prog.lines.append('X %g' % hr.get('us', 5))
    prog.poll(REG['STATUS'], 0, 1, INIT_WAIT_US)
    event_queue_on(sc, prog, eq_base, eq_size, hr.get('enable_first'))
    for c, p in sorted(rx_plan.items()):
        rx_ring_lines(prog, p, sc.chans[c]['rx']['buf_size'], len(p['bufs']) - 1, 0, p['limit'])
    for c, p in sorted(tx_plan.items()):
        tx_ring_lines(prog, p, len(p['bufs']) - 1)
    channel_config(sc, prog, rx_plan, tx_plan)
    swaps, swap_word = initial_map(sc, prog)
    prog.w(REG['MAP_SWAP'], swap_word)
    cfg_lines = list(prog.lines)
    prog.poll(REG['MAP_BUSY'], 0, 0xFFFFFFFF, SWAP_WAIT_US)
    cmds = channel_starts(rx_plan, tx_plan, tx_timelines, every=True)
    for op, d, c in cmds:
        prog.w(REG['CMD'], cmd_word(op, d, c))
    if not hr.get('enable_first'):
        prog.w(REG['CTRL'], CTRL_EQ_EN | CTRL_ENABLE)
    groups.at(h0, hr['frame'])['lines'].extend(prog.lines)
    # time taken: the sweep (2 * H * S cycles), the lines (the polls as the time they
    # take), and for MAP_BUSY one frame of every highway (the down-lane stream's
    # frames on a highway without a clock)
    def cost(lines):
        return line_cost(x for x in lines if not x.startswith('P '))
    t = sc.rst_release_us + 2 * sc.H * sc.S / 80.0 + cost(cfg_lines)
    t += 125.0 + 10.0 + cost(prog.lines[len(cfg_lines):])
    for h in range(sc.H):
        if t > pulse_us(sc, h, sc.restart_frame[h]):
            raise CaseError('restart ends at about %.0f us, after frame %d of highway %d'
                            % (t, sc.restart_frame[h], h))
    # events: only those of the restart and after it are in the queue
    keep = []
    for ev in events:
        h = event_hwy(sc, ev)
        if ev[4] >= (min(sc.rst_frame.values()) if h is None else sc.rst_frame[h]) + 2:
            keep.append(ev)
    new = setup_events(sc, swaps, [(OPS[op], DIRS[d], c) for op, d, c in cmds])
    new = [ev[:4] + (sc.restart_frame[event_hwy(sc, ev)] - 0.5,) for ev in new]
    events[:] = keep + new


def build(sc, rx_rings, tx_timelines, events):
    """Program text, plusargs and layout; appends the command, swap and
    setup events the program causes to events."""
    mem = HostMemory()
    prog = Program()
    nev = len(events) + 4 * len(sc.chans) + 4 * sc.H + 4 * len(sc.changes) + \
        6 * len(sc.cmds) + 64
    if sc.loss_accounting:
        # room for a LOST or UNDERRUN event of every frame
        nev += sum(len(e) for ep in rx_rings.values() for e in ep) + \
            sum(len(tl.ring) for tl in tx_timelines.values())
    eq_size = sc.eq_size_force or max(4, min(15, math.ceil(math.log2(2 * nev))))
    if (1 << eq_size) < nev and sc.events_mode != 'off':
        raise CaseError('event queue cannot hold %d events' % nev)
    eq_base = mem.alloc(4 << eq_size, 64)
    rings, rx_plan, tx_plan = plan_memory(sc, mem, rx_rings, tx_timelines)
    feed = host_feed(sc, rx_plan, tx_plan)
    setup(sc, prog, eq_base, eq_size, rx_plan, tx_plan, tx_timelines, events)
    groups = Groups()
    map_changes(sc, groups, events)
    tx_spread(sc, groups, tx_timelines, events, line_cost(prog.lines))
    commands(sc, groups, rx_plan, tx_plan, tx_timelines, events)
    line_down_program(sc, groups, tx_plan, events)
    for item in sc.prog:
        g = groups.at(item.get('hwy', 0), item['frame'])
        g['lines'].extend(('EVQ', line) for line in item['lines'])
    enable.program(sc, groups)
    for ev in sc.events_extra:
        # an INFO given as a list: the values allowed, null for an event that may be missing
        info = tuple(ev[3]) if isinstance(ev[3], list) else ev[3]
        events.append(tuple(ev[:3]) + (info, ev[4] if len(ev) > 4 else 0.0))
    if sc.window_us:
        # the loaded window, on highway 0's frame pulses inside it
        first, last = sc.window_us
        f0 = next(f for f in range(sc.nframes) if pulse_us(sc, 0, f) >= first)
        f1 = max(f for f in range(sc.nframes) if pulse_us(sc, 0, f) <= last)
        if f0 >= f1:
            raise CaseError('loaded window shorter than a frame')
        groups.at(0, f0)['lines'].append('L 1')
        groups.at(0, f1)['lines'].append('L 0')
    events.extend(clk_loss_loa(events))
    if sc.hw_reset:
        restart(sc, groups, eq_base, eq_size, rx_plan, tx_plan, tx_timelines, events)
    sc.event_error_entries = event_errors(sc, events)
    evq = EventQueueModel(1 << eq_size, events, eq_base)
    if sc.bringup:
        evq.coal_count = sc.bringup['coal_count']
        evq.coal_time = sc.bringup['coal_time']

    ordered = sorted(groups.groups.values(),
                     key=lambda g: (pulse_us(sc, g['h'], g['f']), g['order']))
    # program time as a slow host spends it: the setup has to end within the
    # idle lead-in, and a map change within the frame before its swap
    now = line_cost(prog.lines) + (0.0 if sc.reset_us is None else reset_us(sc))
    if not sc.loopback and now > 0.8 * 125.0 * sc.lead:
        raise CaseError('setup takes about %.0f us, more than the lead-in' % now)
    prog.lines.append('# timed actions (frame pulses counted from 0)')
    for g in ordered:
        if g.get('enable'):
            enable.check_timing(sc, g, now, ordered)
        now = max(now, pulse_us(sc, g['h'], g['f'])) + (sc.settle_us if g['settle'] else 0)
        now += line_cost(x for x in g['lines'] if isinstance(x, str))
        if g['settle'] and now > pulse_us(sc, g['h'], g['f']) + 125.0 * (sc.S - 2) / sc.S:
            raise CaseError('map change on highway %d at frame %d cannot be written in time'
                            % (g['h'], g['f'] + 1))
        prog.lines.append('F %d %d' % (g['h'], g['f']))
        if g['settle']:
            prog.lines.append('T %d' % sc.settle_us)
        for line in g['lines']:
            if isinstance(line, tuple):
                prog.lines.append(evq.line(line[1], g['f'] + (0.3 if g['settle'] else 0.0)))
            else:
                prog.lines.append(line)
    # registers.rst, CTRL.EQ_EN: events posted while CTRL.EQ_EN = 0 are not written; the OVERFLOW
    # event carries their count once the queue is enabled again
    for ev in evq.dropped:
        events.remove(ev)
    for n, t in evq.overflows:
        events.append((EV_OVERFLOW, 0, 0, n, t))
    prog.lines.append('# let every highway reach the end of the stimulus')
    for h in range(sc.H):
        prog.lines.append('F %d %d' % (h, sc.nframes - 1))
    if sc.bus_errors:
        prog.lines.append('# BUS_ERR (stopped until reset) on the channels that got ERR only')
        prog.lines.extend(dstat_reads(sc, rx_plan, tx_plan))
    prog.lines.append('E')
    head = ['# host program for case %s (%s)' % (sc.name, sc.config)]
    plus = plusargs(sc, rx_plan, tx_plan, rings, eq_base, eq_size)
    layout = {'eq_base': eq_base, 'eq_size': eq_size, 'rings': rings,
              'rx_plan': rx_plan, 'tx_plan': tx_plan, 'feed': feed}
    return head + prog.lines, plus, layout


def event_errors(sc, events):
    """Event entries whose write gets ERR: case event_errors {entries} or {count, first}
    drawn among the entries written whatever the bus errors leave out."""
    spec = sc.event_errors
    if not spec:
        return []
    if 'entries' in spec:
        return sorted(spec['entries'])
    optional = sum(b[4] - b[3] for b in sc.ev_bounds) + \
        sum(1 for ev in events if isinstance(ev[3], tuple) and None in ev[3])
    first = spec.get('first', 8)
    last = len(events) - optional - 1
    if last - first < spec['count']:
        raise CaseError('%d event errors in entries %d..%d' % (spec['count'], first, last))
    return sorted(sc.err_rng.sample(range(first, last), spec['count']))


def dstat_reads(sc, rx_plan, tx_plan):
    """RX_DSTAT/TX_DSTAT.BUS_ERR of every channel: set where a transfer got ERR and no reset
    followed."""
    lines = []
    for d, plan in (('rx', rx_plan), ('tx', tx_plan)):
        for c in sorted(plan):
            err = any(b['dir'] == d and b['chan'] == c for b in sc.bus_errors) and not any(
                cmd['chan'] == c and cmd.get('dir', 'rx') == d and cmd['op'] == 'reset'
                for cmd in sc.cmds)
            lines.append('R %05x %08x %08x' % (DMA_STAT + 16 * c + 4 * DIRS[d],
                                               DSTAT_BUS_ERR if err else 0, DSTAT_BUS_ERR))
    return lines


def plusargs(sc, rx_plan, tx_plan, rings, eq_base, eq_size):
    plus = ['+stall=%g' % sc.stall, '+ack_min=%d' % sc.ack_min, '+ack_max=%d' % sc.ack_max]
    if sc.err_mode == 'drop':
        plus.append('+err_mode=drop')
    for b in sc.bus_errors:
        c = b['chan']
        p = rx_plan[c] if b['dir'] == 'rx' else tx_plan[c]
        if b['kind'] == 'desc':
            addr = p['ring'] + 8 * b['frame']          # word 0 of the descriptor
        elif b['kind'] == 'status':
            addr = p['ring'] + 8 * b['frame'] + 4      # the write of word 1, not its fetch
        else:
            buf = p['bufs'][0][b['frame']]
            addr = (buf if b['dir'] == 'rx' else buf[0]) + 4 * b.get('word', 0)
        if not b['rule']:
            plus.append('+err_addr=%08x' % addr)
        else:
            write = b['kind'] == 'status' or b['kind'] == 'data' and b['dir'] == 'rx'
            plus.append('+err_rule=%08x:%08x:%s:1' % (addr, addr + 4, 'w' if write else 'r'))
    for e in sc.event_error_entries:
        addr = eq_base + 4 * (e % (1 << eq_size))
        plus.append('+err_rule=%08x:%08x:w:1' % (addr, addr + 4))
    for u in sc.underruns:
        plus.append('+hold=%08x:%08x:%d' % hold_window(sc, u, tx_plan))
    for h in range(sc.H):
        plus.append('+ppm%d=%d' % (h, sc.ppm[h]))
        plus.append('+phase%d=%d' % (h, sc.phase_ns[h]))
    for ft in sc.fp_faults:
        plus.append('+fp_fault%d=%d:%s' % (ft['hwy'], ft['frame'], ft['kind']))
    for st in sc.clk_stops:
        plus.append('+clk_stop%d=%d:%d' % (st['hwy'], st['frame'], st['us']) +
                    (':%d' % st['bit'] if st.get('bit') else ''))
    if sc.loopback:
        plus.append('+loopback=1')
    if sc.reset_us is not None:
        plus.append('+reset_us=%g' % sc.reset_us)
    plus.append('+drain_us=%d' % sc.drain_us)
    if sc.service_cycles:
        plus.append('+service_cycles=%d' % sc.service_cycles)
    plus.append('+seed=%d' % sc.seed)
    plus.append('+eq_base=%08x' % eq_base)
    plus.append('+eq_size=%d' % eq_size)
    for (c, d), (addr, log2) in sorted(rings.items()):
        plus.append('+ring%d%s=%08x:%d' % (c, 'r' if d == 'rx' else 't', addr, log2))
    plus += hostmem.alt_ring_plusargs(sc, rx_plan) + hostmem.plusargs(sc)
    return plus


def line_cost(lines):
    """Microseconds a host spends: 0.1 per register access, 0.0125 per preload,
    a poll's limit."""
    t = 0.0
    for line in lines:
        if line[:2] == 'M ':
            t += 0.0125
        elif line[:2] == 'P ':
            t += int(line.split()[4])          # as long as the harness waits
        elif line[:1] in 'WR':
            t += 0.1
    return t


class EventQueueModel:
    """Event queue and coalescing per registers.rst and registers.rst, CTRL.EQ_EN, driven by the
    expected events' estimated times (line frames) and the program's own
    writes. The setup enables the queue (CTRL.EQ_EN) before any event; while a
    program line has it at 0, events count in EQ_LOST and are not written, and
    the OVERFLOW event reports them once it is 1 again and there is space."""

    def __init__(self, size, events, base=0):
        self.size = size
        self.base = base
        self.events = sorted(events, key=lambda e: e[4])
        self.next = 0
        self.alloc = self.prod = self.cons = self.lost = 0
        self.pending_ovf = False
        self.ovf_sticky = False
        self.loa_sticky = False
        self.coal_count = 0
        self.coal_time = 0
        self.timer_from = None
        self.now = 0.0
        self.enabled = True
        self.dropped = []         # events not written while EQ_EN = 0
        self.overflows = []       # (N, time) of the OVERFLOW events written

    def _overflow(self, t):
        # written as soon as space returns, carrying the drops so far
        if self.enabled and self.alloc - self.cons < self.size:
            self.overflows.append((self.lost, t))
            self.alloc += 1
            self.prod += 1
            self.lost = 0
            self.pending_ovf = False
            if self.timer_from is None:
                self.timer_from = t

    def _post(self, ev):
        t = ev[4]
        if self.pending_ovf:
            self._overflow(t)
        if not self.enabled:
            self.lost += 1
            self.pending_ovf = True
            self.dropped.append(ev)
            return
        if self.alloc - self.cons >= self.size:
            self.lost += 1
            self.ovf_sticky = True
            self.pending_ovf = True
            return
        self.alloc += 1
        self.prod += 1
        if self.timer_from is None:
            self.timer_from = t

    def advance(self, t, strict=True):
        while self.next < len(self.events):
            ev = self.events[self.next]
            if ev[4] > t:
                break
            if strict and t - ev[4] < 0.5:
                raise CaseError('program check at frame %.1f too close to an event' % t)
            if ev[0] == EV_LOA and ev[3] == 1:
                self.loa_sticky = True
            self._post(ev)
            self.next += 1
        if strict and self.next < len(self.events) and self.events[self.next][4] - t < 0.15:
            raise CaseError('program check at frame %.1f too close to an event' % t)
        self.now = t

    def irq_status(self):
        ev = self.prod != self.cons and self.prod - self.cons >= max(1, self.coal_count)
        if self.coal_time and self.prod != self.cons and self.timer_from is not None:
            elapsed = (self.now - self.timer_from) * 125.0
            if abs(elapsed - self.coal_time) < 70:
                raise CaseError('coalescing time check too close to the limit')
            ev = ev or elapsed >= self.coal_time
        return int(ev) | self.ovf_sticky << 1 | self.loa_sticky << 3

    def line(self, text, t):
        parts = text.split()
        op = parts[0]
        if op not in ('R', 'W', 'WE'):
            return text                   # waits and memory checks pass unchanged
        name = parts[1]
        needs = '?' in parts or 'prod' in parts
        modelled = needs or (op == 'W' and name in EVQ_REGS)
        if modelled:
            # a change of EQ_EN must not fall near an event: which side it is on decides
            self.advance(t, strict=needs or name == 'CTRL')
        addr = REG[name] if name in REG else int(name, 16)
        if op == 'R':
            mask = int(parts[3], 16) if len(parts) > 3 else 0xFFFFFFFF
            if parts[2] != '?':
                val = int(parts[2], 16)
            elif name == 'IRQ_STATUS':
                if self.dropped and mask & 2:
                    raise CaseError('IRQ_STATUS.OVERFLOW after drops while EQ_EN = 0: not '
                                    'specified')
                val = self.irq_status()
            else:
                val = {'EQ_PROD': self.prod & 0xFFFF, 'EQ_CONS': self.cons & 0xFFFF,
                       'EQ_LOST': self.lost, 'EQ_BASE': self.base,
                       'EQ_SIZE': self.size.bit_length() - 1}[name]
            return 'R %05x %08x %08x' % (addr, val & mask, mask)
        arg = parts[2]
        if arg == 'prod':
            val = self.prod & 0xFFFF
        else:
            val = int(arg, 16)
        if op == 'W' and modelled:
            if name == 'EQ_CONS':
                self.cons = val
                self.timer_from = None if self.prod == self.cons else t
                if self.pending_ovf:
                    self._overflow(t)
            elif name == 'IRQ_STATUS':
                if val & 2:
                    self.ovf_sticky = False
                if val & 8:
                    self.loa_sticky = False
            elif name == 'COAL_COUNT':
                self.coal_count = val
            elif name == 'COAL_TIME':
                self.coal_time = val
            elif name == 'CTRL':
                self.enabled = bool(val & CTRL_EQ_EN)
                if self.enabled and self.pending_ovf:
                    self._overflow(t)
            elif name in ('EQ_BASE', 'EQ_SIZE'):
                raise CaseError('a program line moves the event queue: not modelled')
        return '%s %05x %08x' % (op, addr, val)
