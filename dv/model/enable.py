# CTRL.ENABLE cleared and set again under traffic (case key ``enable_off``): the receive
# bytes the engine sees as 0xFF, the transmit line-down it makes, the all-ones line and the
# program lines (registers.rst, CTRL; architecture.rst, Receive engine, Input; Line down).
import math

from cases import CaseError, pulse_us
from expect import frame_at
from tdm import popcount

ISSUE_US = 2.5      # last bit of a receive word to its bytes leaving R0: crossing, arbitration
WRITE_US = 1.0      # F line (bit 0 of the frame sampled) to the CTRL write taking effect
LAUNCH_SLOTS = 3    # transmit bytes requested or prefetched before a change of ENABLE
EDGE_BITS = 16      # a flag and its neighbours: no frame boundary this close to a change
QUIET_US = 400.0    # no program line that waits (V, P, Q, U, K, T) this long before a change


def expand(sc, spec):
    """enable_off [{hwy, frame, frames}]: CTRL.ENABLE = 0 written at pulse ``frame`` of
    ``hwy``, 1 again at pulse ``frame + frames``; CTRL.EQ_EN stays 1."""
    sc.enable_off = []
    for x in spec.get('enable_off', []):
        ev = {'hwy': x.get('hwy', 0), 'f_off': x['frame'], 'f_on': x['frame'] + x['frames']}
        if not 0 <= ev['hwy'] < sc.H or not sc.lead < ev['f_off'] < ev['f_on'] < sc.nframes - 4:
            raise CaseError('enable_off %s: hwy, frame after the lead-in, frames > 0 and '
                            'four frames before the end' % x)
        if sc.enable_off and ev['f_off'] <= sc.enable_off[-1]['f_on'] + 8:
            raise CaseError('enable_off: in order, eight frames apart')
        sc.enable_off.append(ev)
    sc.rx_ff = []
    if not sc.enable_off:
        return
    if sc.clk_stops or sc.fp_faults or sc.line_downs or sc.hw_reset or sc.loopback or \
            sc.rx_substitute or sc.underruns or sc.tx_abort_at or sc.bus_errors or \
            sc.loss_accounting or sc.tx_spread:
        raise CaseError('enable_off with clock stops, pulse faults, line-downs, rst_ni pulses, '
                        'loopback, underruns, transmit aborts, bus errors or loss accounting: '
                        'not modelled')
    for ev in sc.enable_off:
        h0 = ev['hwy']
        ev['t_off'] = line_us(sc, h0, ev['f_off'] * 8 * sc.S + 0.5)
        ev['t_on'] = line_us(sc, h0, ev['f_on'] * 8 * sc.S + 0.5)
        ev['bands'] = {}
        for h in range(sc.H):
            # receive words whose bytes R0 issues while ENABLE = 0 (architecture.rst, Receive
            # engine, Input): certainly from late_off to early_on, perhaps from early_off to
            # late_on. The decode takes the widest span, its timing variant the narrowest.
            early_off = first_word(sc, h, ev['t_off'] - ISSUE_US)
            late_off = first_word(sc, h, ev['t_off'] + WRITE_US)
            early_on = first_word(sc, h, ev['t_on'] - ISSUE_US)
            late_on = first_word(sc, h, ev['t_on'] + WRITE_US)
            end = sc.nframes * sc.S
            sc.rx_ff.append({'hwy': h, 'span': (4 * early_off, min(end, 4 * late_on)),
                             'alt': (4 * late_off, min(end, 4 * early_on))})
            ev['bands'][h] = ((4 * early_off, 4 * late_off), (4 * early_on, 4 * late_on))


def bit_us(sc, h):
    """Bit period of highway h's framer, its ppm offset included."""
    return 125.0 / (8 * sc.S) / (1 + sc.ppm[h] * 1e-6)


def line_us(sc, h, k):
    """Time of line bit k (counted from frame 0's pulse) of highway h."""
    return sc.phase_ns[h] / 1000.0 + k * bit_us(sc, h)


def first_word(sc, h, t):
    """First receive word of highway h whose last bit is sampled at or after t."""
    k = (t - sc.phase_ns[h] / 1000.0) / bit_us(sc, h)
    return max(0, math.ceil((k - 31.5) / 32))


def line_byte(sc, h, t):
    """Line byte (frame * S + slot) of highway h on the line at t."""
    return max(0, int((t - sc.phase_ns[h] / 1000.0) / bit_us(sc, h)) // 8)


def chan_bits_before(sc, tl, cap, c, h, byte):
    """Channel bits of c that precede line byte ``byte`` of highway h."""
    f = min(byte // sc.S, len(cap) - 1)
    s = byte - f * sc.S
    tab = tl.table(h, f)
    return cap[f] + sum(popcount(e[1]) for e in tab[:s] if e and e[0] == c)


def check_rx(sc, intents, rx_cmds):
    """The decode's two spans may differ only inside frames: no frame boundary of a receive
    channel lies in the words whose side of a change is open, and its commands are either
    well inside the certain span or away from both changes."""
    for ev in sc.enable_off:
        for c, its in sorted(intents.items()):
            h = sc.rx_hwy[c]
            cap = sc.rx_cap[c]
            for what, (a, b) in zip(('cleared', 'set'), ev['bands'][h]):
                lo = chan_bits_before(sc, sc.rx_map, cap, c, h, a) - EDGE_BITS
                hi = chan_bits_before(sc, sc.rx_map, cap, c, h, b) + EDGE_BITS
                for n, it in enumerate(its):
                    if lo <= it['start'] <= hi or lo <= it['end'] <= hi:
                        raise CaseError('rx channel %d: frame %d starts or ends where '
                                        'CTRL.ENABLE is %s (frame %d)'
                                        % (c, n, what, frame_at(cap, it['start'])))
        for c, cmds in sorted(rx_cmds.items()):
            h = sc.rx_hwy[c]
            (_, sure_a), (sure_b, _) = ev['bands'][h]
            (wide_a, _), (_, wide_b) = ev['bands'][h]
            for f, op, _ in cmds:
                a, b = (f - 1) * sc.S, (f + 2) * sc.S
                if not (sure_a <= a and b <= sure_b or b <= wide_a or wide_b <= a):
                    raise CaseError('rx %s on channel %d at frame %d: near a change of '
                                    'CTRL.ENABLE' % (op, c, f))


def tx_apply(sc, timelines):
    """Each transmit channel sees requests without line_ok while ENABLE = 0
    (architecture.rst, Transmit engine, Line down): the frame in flight ends like an
    underrun (abort, UNDERRUN with its sent number, written back), no frame starts, and the
    frames behind it follow once ENABLE is set, after MIN_FLAGS flags. The line itself sends
    all ones (registers.rst, CTRL). Returns the UNDERRUN events."""
    events = []
    sc.tx_ones = {}
    if not sc.enable_off:
        return events
    for cmd in sc.cmds:
        if cmd.get('dir') == 'tx':
            raise CaseError('transmit commands with enable_off: not modelled')
    for ev in sc.enable_off:
        for c, tl in sorted(timelines.items()):
            h = sc.tx_hwy[c]
            sf = tl.tx['start_frame']
            if sf is None or sf >= ev['f_off'] - 2:
                raise CaseError('tx channel %d: enable_off needs tx.start_frame before the '
                                'change' % c)
            down = chan_bits_before(sc, sc.tx_map, tl.cap, c, h, line_byte(sc, h, ev['t_off']))
            up = chan_bits_before(sc, sc.tx_map, tl.cap, c, h,
                                  line_byte(sc, h, ev['t_on']) + 1)
            # started at a pulse, a channel's frames are placed within a line frame
            u = tl.line_down(down, up, 1, 'CTRL.ENABLE cleared')
            if u:
                events.append(u)
                # the frame behind the cut one starts after flags sent with ENABLE set
                sc.tx_not_before.setdefault(c, []).append([len(tl.out), up])
        for h in range(sc.H):
            # bytes launched wholly between the change taking effect and ENABLE set again
            b = bit_us(sc, h)
            p = sc.phase_ns[h] / 1000.0
            t0 = ev['t_off'] + WRITE_US + LAUNCH_SLOTS * 8 * b
            lo = math.ceil(((t0 - p) / b - 0.5) / 8)
            hi = math.floor(((ev['t_on'] - p) / b - 7.5) / 8) + 1
            sc.tx_ones.setdefault(h, []).append([lo, min(hi, sc.nframes * sc.S)])
    return events


def program(sc, groups):
    """The CTRL writes, first at their pulse, each read back."""
    import hostprog     # it builds on this module, so it is loaded here
    for ev in sc.enable_off:
        for f, on in ((ev['f_off'], 0), (ev['f_on'], hostprog.CTRL_ENABLE)):
            g = groups.at(ev['hwy'], f)
            if g['settle']:
                raise CaseError('CTRL.ENABLE change at frame %d with a map change there' % f)
            val = hostprog.CTRL_EQ_EN | on
            g['lines'][0:0] = ['W %05x %08x' % (hostprog.REG['CTRL'], val),
                               'R %05x %08x 00000003' % (hostprog.REG['CTRL'], val)]
            g['enable'] = True


def check_timing(sc, g, now, ordered):
    """A change is written at its pulse: the program is not behind, and nothing before it
    waits in the QUIET_US before."""
    t = pulse_us(sc, g['h'], g['f'])
    if now > t + WRITE_US / 2:
        raise CaseError('CTRL.ENABLE change at frame %d: the program is %.1f us behind'
                        % (g['f'], now - t))
    for g2 in ordered:
        t2 = pulse_us(sc, g2['h'], g2['f'])
        if g2 is g or not t - QUIET_US <= t2 <= t:
            continue
        for line in g2['lines']:
            if isinstance(line, str) and line[:2] in ('V ', 'P ', 'Q ', 'U ', 'K ', 'T ') or \
                    g2['settle']:
                raise CaseError('CTRL.ENABLE change at frame %d: a program line that waits '
                                '%.0f us before it' % (g['f'], t - t2))
