# Case files (dv/tests/cases/<case>.json) expanded into a scenario: channels,
# maps and their changes, frames per direction, commands and timed actions.
import json
import os
import random

import hdlc
from tdm import CONFIGS, MapTimeline

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'tests', 'cases')

RX_DEFAULT = {'fcs': 16, 'max_len': 0, 'frame_ev': True, 'units': None, 'thresh': 0,
              'buf': None, 'idle': 'flags', 'unused': 'ones', 'desc_limit': None, 'spare': 0}
TX_DEFAULT = {'fcs': 16, 'frame_ev': True, 'idle': 'flags', 'min_flags': 1,
              'units': None, 'thresh': 0, 'start_frame': None}


class CaseError(Exception):
    pass


def merge(base, over):
    out = dict(base)
    for k, v in over.items():
        if isinstance(v, dict) and isinstance(out.get(k), dict):
            out[k] = merge(out[k], v)
        else:
            out[k] = v
    return out


def case_names():
    return sorted(f[:-5] for f in os.listdir(CASE_DIR) if f.endswith('.json'))


def load_raw(name):
    path = os.path.join(CASE_DIR, name + '.json')
    if not os.path.exists(path):
        raise CaseError('no case file %s' % path)
    with open(path) as fh:
        return json.load(fh)


def configs_of(raw):
    return raw.get('configs', ['linecard', 'minimal'])


def parse_mask(m):
    if isinstance(m, str):
        return int(m, 16)
    return int(m)


def parse_slots(spec, default_mask=0xFF):
    """[s, ...] or [[s, mask], ...] or {'first': a, 'count': n, 'mask': m}."""
    if isinstance(spec, dict):
        mask = parse_mask(spec.get('mask', default_mask))
        return [(spec['first'] + i * spec.get('step', 1), mask) for i in range(spec['count'])]
    out = []
    for s in spec:
        if isinstance(s, list):
            out.append((int(s[0]), parse_mask(s[1])))
        else:
            out.append((int(s), default_mask))
    return out


# --- payloads -----------------------------------------------------------------

HEAVY = (0x7E, 0xFF, 0x3F, 0xFC, 0x7C, 0x1F, 0xF8, 0xFE, 0x7F, 0xBF)
PLAIN = tuple(b for b in range(256) if b not in (0x7E, 0xFF))


def make_payload(style, length, rng, fcs=16):
    if isinstance(style, dict):
        keys = sorted(style)
        style = rng.choices(keys, [style[k] for k in keys])[0]
    if style.startswith('hex:'):
        return bytes.fromhex(style[4:])
    if style == 'random':
        return rng.randbytes(length)
    if style == '7e':
        return b'\x7e' * length
    if style == 'ff':
        return b'\xff' * length
    if style == 'zeros':
        return b'\x00' * length
    if style == 'count':
        return bytes(i & 0xFF for i in range(length))
    if style == 'heavy':
        return bytes(rng.choice(HEAVY) if rng.random() < 0.8 else rng.getrandbits(8)
                     for _ in range(length))
    if style == 'nostuff':
        return nostuff_payload(length, rng, fcs)
    if style.startswith('7eff:'):
        # that share of the octets 0x7E or 0xFF, the others random and neither
        share = float(style[5:])
        return bytes(rng.choice((0x7E, 0xFF)) if rng.random() < share else
                     rng.choice(PLAIN) for _ in range(length))
    raise CaseError('unknown payload style %s' % style)


def _no_stuff_table():
    """Per ones run carried in: the octets that reach no run of five, and
    the run they leave."""
    table = []
    for run in range(5):
        row = []
        for b in range(256):
            r = run
            ok = True
            for i in range(8):
                r = r + 1 if (b >> i) & 1 else 0
                if r >= 5:
                    ok = False
                    break
            if ok:
                row.append((b, r))
        table.append(row)
    return table


NO_STUFF = _no_stuff_table()


def nostuff_payload(length, rng, fcs):
    """Payload whose data and FCS need no inserted zero (fixed line length)."""
    for _ in range(200):
        out = bytearray()
        run = 0
        for _ in range(length - 1):
            b, run = rng.choice(NO_STUFF[run])
            out.append(b)
        row = NO_STUFF[run]
        k0 = rng.randrange(len(row))
        for k in range(len(row)):
            cand = bytes(out) + bytes((row[(k0 + k) % len(row)][0],))
            data = cand + hdlc.fcs_octets(cand, fcs)
            if len(hdlc.stuff_bytes(data)[0]) == 8 * len(data):
                return cand
    raise CaseError('no stuffing-free payload of %d octets' % length)


# --- scenario -------------------------------------------------------------------

class Scenario:
    pass


def rule_units(nslots):
    return max(1, (nslots + 1) // 2)


def expand(name, config, raw=None):
    if config not in CONFIGS:
        raise CaseError('unknown config %s' % config)
    raw = raw or load_raw(name)
    if config not in configs_of(raw):
        raise CaseError('case %s does not run in %s' % (name, config))
    spec = merge(raw, raw.get(config, {}))
    cfg = CONFIGS[config]
    sc = Scenario()
    sc.name = name
    sc.config = config
    sc.H, sc.S, sc.C = cfg['H'], cfg['S'], cfg['C']
    sc.units_total = cfg['units']
    sc.settle_us = cfg['settle_us']
    sc.seed = spec.get('seed', 1)
    rng = random.Random('%s/%s/%d' % (name, config, sc.seed))
    sc.rng = rng
    fr = spec.get('frames', {})
    sc.lead = fr.get('lead', 8)
    sc.traffic = fr.get('traffic', 40)
    sc.tail = fr.get('tail', 8)
    sc.nframes = sc.lead + sc.traffic + sc.tail
    sc.drain_us = spec.get('drain_us', 2000)
    host = spec.get('host', {})
    sc.stall = host.get('stall', 0.5)
    sc.ack_min = host.get('ack_min', 1)
    sc.ack_max = host.get('ack_max', 3)
    sc.err_mode = host.get('err_mode', 'answer-all')
    if sc.err_mode not in ('answer-all', 'drop') or not 0 <= sc.ack_min <= sc.ack_max:
        raise CaseError('host: err_mode answer-all or drop, 0 <= ack_min <= ack_max')
    # host rings of a fixed size, refilled by the host service every service_cycles: every
    # receive descriptor given, tx_given transmit frames at a time
    sc.ring = host.get('ring')
    sc.tx_given = host.get('tx_given', sc.ring)     # default: the whole ring
    sc.service_cycles = host.get('service_cycles', 0)
    if sc.ring is not None:
        if sc.ring not in [1 << k for k in range(1, 13)] or \
                not isinstance(sc.tx_given, int) or not 1 <= sc.tx_given <= sc.ring:
            raise CaseError('host: ring 2..4096 (a power of two), 1 <= tx_given <= ring')
    sc.load_window = bool(spec.get('load_window', False))
    sc.window_us = None         # the loaded window, once the frames are placed
    framer = spec.get('framer', {})
    sc.loopback = bool(framer.get('loopback', False))
    sc.ppm = {}
    sc.phase_ns = {}
    ppm = framer.get('ppm', 'random')
    phase = framer.get('phase_ns', 'random')
    for h in range(sc.H):
        sc.ppm[h] = (rng.randint(-50, 50) if ppm == 'random' else
                     int(ppm.get(str(h), 0)) if isinstance(ppm, dict) else int(ppm))
        sc.phase_ns[h] = (rng.randrange(0, 125000, 125) if phase == 'random' else
                          int(phase.get(str(h), 0)) if isinstance(phase, dict) else int(phase))
    # power-on reset length, and each highway's first clock edge relative to its release
    sc.reset_us = spec.get('reset_us')
    start = framer.get('start_us')
    if start is not None:
        for h in range(sc.H):
            rel = start.get(str(h)) if isinstance(start, dict) else start
            if rel is not None:
                sc.phase_ns[h] = int(round(1000 * (reset_us(sc) + rel)))
                if sc.phase_ns[h] < 0:
                    raise CaseError('highway %d starts before time 0: lengthen reset_us' % h)
    # a fault with count repeats on that many frames from frame
    sc.fp_faults = [dict(ft, frame=ft['frame'] + i) for ft in framer.get('faults', [])
                    for i in range(ft.get('count', 1))]
    for ft in sc.fp_faults:
        ft.pop('count', None)
    sc.clk_stops = framer.get('clk_stops', [])
    for st in sc.clk_stops:
        if not 0 <= st.get('bit', 0) < 8 * sc.S:
            raise CaseError('clock stop %s: bit inside the frame' % st)
    sc.events_mode = spec.get('events', 'strict')
    sc.events_ignore = [tuple(x) for x in spec.get('events_ignore', [])]
    sc.targets = spec.get('targets', {})
    sc.swap_all = spec.get('swap_all', True)
    sc.prog = spec.get('prog', [])
    sc.bus_errors = [dict(b) for b in spec.get('bus_errors', [])]
    sc.event_errors = spec.get('event_errors', {})
    # bus-error randoms on their own stream, so errors do not move the traffic
    sc.err_rng = random.Random('%s/%s/%d/bus_errors' % (name, config, sc.seed))
    sc.ev_bounds = []
    sc.ev_fence = []
    sc.rx_bounds = {}
    sc.rx_ring_need = {}
    sc.tx_bounds = {}
    sc.tx_wb_bounds = {}
    sc.underruns = spec.get('underruns', [])
    sc.line_downs = [dict(x) for x in spec.get('line_downs', [])]
    sc.tx_abort_at = [dict(x) for x in spec.get('tx_abort_at', [])]
    sc.rx_lap = {}        # receive channels whose descriptors software gives again
    sc.refills = spec.get('refills', [])
    sc.rx_substitute = spec.get('rx_substitute', [])
    sc.map_busy_probe = spec.get('map_busy_probe', False)
    sc.events_extra = spec.get('events_extra', [])
    sc.eq_size_force = spec.get('eq_size')
    sc.optional_events = bool(spec.get('optional_events', False))
    sc.cmd_order = bool(spec.get('cmd_order', False))
    sc.loss_accounting = bool(spec.get('loss_accounting', False))
    sc.tx_spread = spec.get('tx_spread')
    sc.source_drops = [list(x) for x in spec.get('source_drops', [])]
    import hostmem      # it builds on this module, so it is loaded here
    hostmem.expand(sc, spec)
    sc.bringup = None
    if spec.get('bringup'):
        sc.bringup = merge({'coal_count': 4, 'coal_time': 50, 'irq_enable': 0xF},
                           spec['bringup'])
        if sc.bringup.get('order') not in ('enable_last', 'enable_first'):
            raise CaseError('bringup order: enable_last or enable_first')

    defaults = spec.get('defaults', {})
    rx_def = merge(RX_DEFAULT, defaults.get('rx', {}))
    tx_def = merge(TX_DEFAULT, defaults.get('tx', {}))

    chans = {}
    mapspec = spec.get('map', {'style': 'explicit'})
    for ch in gen_map(mapspec, sc, rng):
        chans[ch['chan']] = ch
    for ch in spec.get('channels', []):
        ch = dict(ch)
        if 'slots' in ch:
            ch['slots'] = parse_slots(ch['slots'], parse_mask(ch.get('mask', 0xFF)))
        if ch['chan'] in chans:
            chans[ch['chan']] = merge(chans[ch['chan']], ch)
        else:
            chans[ch['chan']] = ch
    sc.chans = {}
    for c, ch in sorted(chans.items()):
        if c >= sc.C:
            raise CaseError('channel %d beyond C' % c)
        if ch['hwy'] >= sc.H or any(s >= sc.S for s, _ in ch['slots']):
            raise CaseError('channel %d outside the highways' % c)
        obj = {'chan': c, 'hwy': ch['hwy'], 'slots': ch['slots']}
        obj['tx_slots'] = (parse_slots(ch['tx_slots'], parse_mask(ch.get('mask', 0xFF)))
                           if 'tx_slots' in ch else ch['slots'])
        gen_rx = ch.get('rx', {}) is not None and spec.get('rx', True)
        gen_tx = ch.get('tx', {}) is not None and spec.get('tx', True)
        obj['rx'] = merge(rx_def, ch.get('rx') or {}) if gen_rx else None
        obj['tx'] = merge(tx_def, ch.get('tx') or {}) if gen_tx else None
        if sc.loopback and obj['rx'] and obj['tx']:
            obj['rx']['fcs'] = obj['tx']['fcs']
        sc.chans[c] = obj

    if spec.get('random_settings'):
        for c, o in sorted(sc.chans.items()):
            randomise_settings(o, rng)
    # maps
    sc.rx_map = MapTimeline(sc.H, sc.S)
    sc.tx_map = MapTimeline(sc.H, sc.S)
    sc.rx_map.set_initial({c: (o['hwy'], o['slots']) for c, o in sc.chans.items() if o['rx']})
    sc.tx_map.set_initial({c: (o['hwy'], o['tx_slots']) for c, o in sc.chans.items() if o['tx']})
    sc.changes = []
    chg = spec.get('map_changes', [])
    if isinstance(chg, dict):
        chg = gen_map_changes(chg, sc, rng)
    for item in chg:
        apply_change(sc, item)
    sc.rx_hwy = sc.rx_map.chan_hwy()
    sc.tx_hwy = sc.tx_map.chan_hwy()
    sc.rx_cap = sc.rx_map.capacity(sc.nframes)
    sc.tx_cap = sc.tx_map.capacity(sc.nframes)

    # frames
    traffic = spec.get('traffic', {})
    for c, o in sc.chans.items():
        if o['rx'] is not None:
            o['rx']['frames'] = rx_frames(o, traffic.get('rx'), sc, rng)
        if o['tx'] is not None:
            o['tx']['frames'] = tx_frames(o, o['tx'].get('frames'), traffic.get('tx'), sc, rng)
            o['tx']['reinit'] = None
            # frames software gives to the descriptors as they return, in ring order
            o['tx']['rearm_frames'] = (tx_frames(o, o['tx']['rearm'], None, sc, rng)
                                       if o['tx'].get('rearm') else [])
    sc.cmds = [dict(x) for x in spec.get('cmds', [])]
    for tmpl in spec.get('cmds_all', []):
        for c, o in sorted(sc.chans.items()):
            d = tmpl.get('dir', 'rx')
            if o[d] is not None and (d == 'rx' and c in sc.rx_cap or d == 'tx' and c in sc.tx_cap):
                cmd = dict(tmpl)
                cmd['chan'] = c
                sc.cmds.append(cmd)
    for cmd in sc.cmds:
        if cmd['op'] == 'reset' and cmd.get('dir') == 'tx':
            o = sc.chans[cmd['chan']]
            if 'frames' in cmd:
                cmd['frames_bytes'] = tx_frames(o, cmd['frames'], None, sc, rng)
            elif 'frames_gen' in cmd:
                cmd['frames_bytes'] = tx_frames(o, None, cmd['frames_gen'], sc, rng, own=False)
    sc.hw_reset = spec.get('hw_reset')
    if sc.hw_reset:
        add_hw_reset(sc, rng)
    check_loss_accounting(sc)
    check_tx_spread(sc)
    import enable       # it builds on this module, so it is loaded here
    enable.expand(sc, spec)
    allocate_pools(sc)
    if spec.get('bus_err_random'):
        if sc.hw_reset:
            raise CaseError('hw_reset with bus errors: not modelled')
        sc.bus_errors += gen_bus_errors(spec['bus_err_random'], sc)
    for b in sc.bus_errors:
        if b.get('kind') not in ('data', 'desc', 'status') or b.get('dir') not in ('rx', 'tx') \
                or ('frame' in b) == ('at' in b):
            raise CaseError('bus error %s: dir rx/tx, kind data/desc/status, frame or at' % b)
        # the first entries (data or descriptor at a frame) keep +err_addr and a ring that ends
        # at the failing descriptor; the others are memory rules on one word's first access
        b['rule'] = 'at' in b or 'word' in b or b['kind'] == 'status'
    return sc


def check_loss_accounting(sc):
    """loss_accounting: which frames are LOST or cut by OVERRUN, and which transmit frames
    underrun, is left to the timing; the check counts them against the events
    (mdh_check.check_accounting). Every other event stays exact, so no FRAME_DONE, no
    commands, and frame-pulse faults only on highways without channels; program lines only
    read registers or clear IRQ_STATUS, away from the stall windows."""
    if sc.source_drops and not sc.loss_accounting:
        raise CaseError('source_drops are counted by loss_accounting')
    if not sc.loss_accounting:
        return
    import hostmem
    # frame-pulse faults only on highways without channels (their events given by the case)
    faulted = set(f['hwy'] for f in sc.fp_faults)
    if sc.cmds or sc.refills or sc.bus_errors or sc.event_errors or sc.underruns or \
            sc.line_downs or sc.hw_reset or not hostmem.prog_outside_windows(sc) or \
            faulted & (set(sc.rx_hwy.values()) | set(sc.tx_hwy.values())) or sc.clk_stops or \
            sc.changes or sc.events_mode != 'strict':
        raise CaseError('loss_accounting with commands, faults, map changes or program lines: '
                        'not modelled')
    for c, o in sc.chans.items():
        for d in ('rx', 'tx'):
            if o[d] is not None and o[d]['frame_ev']:
                raise CaseError('loss_accounting: channel %d %s posts FRAME_DONE' % (c, d))
        if o['rx'] is not None and (o['rx']['desc_limit'] is not None or not o['rx']['spare']):
            raise CaseError('loss_accounting: channel %d needs a ring that never runs dry '
                            '(spare, no desc_limit)' % c)


def check_tx_spread(sc):
    """tx_spread {chan, frame}: from that frame the transmit channel is also mapped on its
    slots of every other highway (a map the hardware does not check: architecture.rst,
    Timeslot map, Channels across highways). Its line is not checked; it has a ring of its
    own frames, sent before the spread, and then idles."""
    sp = sc.tx_spread
    if not sp:
        return
    o = sc.chans.get(sp['chan'])
    if o is None or o['tx'] is None or o['rx'] is not None:
        raise CaseError('tx_spread: channel %s must be a transmit-only channel' % sp.get('chan'))
    if not 1 <= sp['frame'] < sc.nframes or sc.changes or sc.hw_reset:
        raise CaseError('tx_spread: frame in range, no other map changes or resets')
    home = o['hwy']
    for h in range(sc.H):
        if h == home:
            continue
        tab = sc.tx_map.table(h, sp['frame'])
        if any(tab[s] is not None for s, _ in o['tx_slots']):
            raise CaseError('tx_spread: slots of channel %d busy on highway %d'
                            % (sp['chan'], h))


def gen_bus_errors(g, sc):
    """Each used channel and direction gets, with probability share, one bus error of a kind
    drawn by weight at a random point of its frames (resolved by the model), on a random word."""
    rng = sc.err_rng
    kinds = g.get('kinds', {'data': 1, 'desc': 1, 'status': 1})
    keys = sorted(kinds)
    out = []
    for c, o in sorted(sc.chans.items()):
        for d, cap in (('rx', sc.rx_cap), ('tx', sc.tx_cap)):
            if o[d] is None or c not in cap or not o[d]['frames'] or \
                    rng.random() >= g.get('share', 0.5):
                continue
            kind = rng.choices(keys, [kinds[k] for k in keys])[0]
            out.append({'dir': d, 'chan': c, 'kind': kind, 'at': rng.random(), 'word': 'random'})
    return out


CLK_LOSS_US = {'linecard': 25.6, 'minimal': 102.4}   # ClkLossCycles at 80 MHz


def reset_us(sc):
    return 2.0 if sc.reset_us is None else float(sc.reset_us)


def stop_bit(sc, st):
    """Line bit of a clock stop: the stop comes before bit `bit` of `frame` (0: before the
    frame's pulse)."""
    return st['frame'] * 8 * sc.S + st.get('bit', 0)


def pulse_us(sc, h, f):
    """Nominal time of frame f's pulse on highway h, its clock stops included."""
    stops = sum(st['us'] for st in sc.clk_stops if st['hwy'] == h and
                stop_bit(sc, st) <= f * 8 * sc.S)
    return sc.phase_ns[h] / 1000.0 + 125.0 * f + stops


def clk_stop_us(sc, st):
    """Nominal time at which the clock of a stop stops (it returns st['us'] later)."""
    b = stop_bit(sc, st)
    before = sum(x['us'] for x in sc.clk_stops if x['hwy'] == st['hwy'] and stop_bit(sc, x) < b)
    return sc.phase_ns[st['hwy']] / 1000.0 + b * 125.0 / (8 * sc.S) + before


def frame_of(sc, h, t_us):
    """Last frame of highway h whose pulse is at or before t_us (-1: none)."""
    f = -1
    while f + 1 < sc.nframes and pulse_us(sc, h, f + 1) <= t_us:
        f += 1
    return f


def add_hw_reset(sc, rng):
    """rst_ni pulsed in mid-traffic (case key hw_reset: hwy, frame, offset_us, us,
    restart_frame, tx): per channel and direction a reset at the end of the frame
    holding the pulse and a start in the frame before the restart frame, marked
    hw. The program pulses rst_ni and brings the block up again (hostprog.restart);
    the frames the tx gen makes are the transmit rings after the restart."""
    hr = sc.hw_reset
    h0 = hr.get('hwy', 0)
    sc.rst_assert_us = pulse_us(sc, h0, hr['frame']) + hr.get('offset_us', 40)
    sc.rst_release_us = sc.rst_assert_us + hr.get('us', 5)
    restart_us = pulse_us(sc, h0, hr['restart_frame'])
    # per highway: the frame holding the pulse, and the restart frame
    sc.rst_frame = {h: frame_of(sc, h, sc.rst_assert_us) for h in range(sc.H)}
    sc.restart_frame = {h: frame_of(sc, h, restart_us) for h in range(sc.H)}
    for h in range(sc.H):
        if sc.restart_frame[h] < sc.rst_frame[h] + 4:
            raise CaseError('highway %d: restart frame too close to the reset' % h)
    if sc.prog or sc.refills or sc.bus_errors or sc.event_errors or sc.underruns or \
            sc.changes or sc.line_downs:
        raise CaseError('hw_reset with program lines, refills, bus errors, underruns, map '
                        'changes or line-downs: not modelled')
    for cmd in sc.cmds:
        if cmd.get('at_frame', 0) >= min(sc.rst_frame.values()):
            raise CaseError('command after the hardware reset: not modelled')
    # a clock stopped across the reset: once CLK_LOSS is up (and a word time), the
    # down-lane stream's 0xFF words close the open receive frames with ABORT before
    # the reset (architecture, Down-lane stream); the reset then falls after that
    # substituted frame
    rx_reset_at = {h: sc.rst_frame[h] + 1 for h in range(sc.H)}
    for st in sc.clk_stops:
        if st.get('bit', 0):
            raise CaseError('hw_reset with a clock stop inside a frame: not modelled')
        t0 = clk_stop_us(sc, st)
        if not (t0 < sc.rst_assert_us and sc.rst_release_us < t0 + st['us']):
            raise CaseError('clock stops other than one across the reset: not modelled')
        if sc.rst_assert_us > t0 + CLK_LOSS_US[sc.config] + 2 * 4 * 125.0 / sc.S:
            # (the last word before the stop may be lost: a frame earlier as the variant)
            sc.rx_substitute = sc.rx_substitute + [{'hwy': st['hwy'], 'count': 1,
                                                    'frames': [st['frame'], st['frame'] - 1]}]
            rx_reset_at[st['hwy']] += 1
    for c, o in sorted(sc.chans.items()):
        if o['rx'] is not None and c in sc.rx_cap:
            h = sc.rx_hwy[c]
            sc.cmds.append({'chan': c, 'dir': 'rx', 'op': 'reset', 'hw': True,
                            'at_frame': rx_reset_at[h]})
            sc.cmds.append({'chan': c, 'dir': 'rx', 'op': 'start', 'hw': True,
                            'at_frame': sc.restart_frame[h] - 1})
        if o['tx'] is not None and c in sc.tx_cap:
            h = sc.tx_hwy[c]
            frames = tx_frames(o, None, hr.get('tx'), sc, rng, own=False)
            if not frames:
                raise CaseError('tx channel %d has no frame after the restart' % c)
            sc.cmds.append({'chan': c, 'dir': 'tx', 'op': 'reset', 'hw': True,
                            'at_frame': sc.rst_frame[h] + 1, 'frames_bytes': frames})
            sc.cmds.append({'chan': c, 'dir': 'tx', 'op': 'start', 'hw': True,
                            'at_frame': sc.restart_frame[h] - 1})


def randomise_settings(o, rng):
    rx, tx = o['rx'], o['tx']
    if rx is not None:
        rx['fcs'] = rng.choice((16, 32))
        rx['max_len'] = rng.randint(24, 160) if rng.random() < 0.3 else 0
        rx['buf'] = 4 * rng.randint(2, 40) if rng.random() < 0.15 else None
        rx['idle'] = rng.choice(('flags', 'ones'))
        rx['unused'] = rng.choice(('ones', 'random'))
        rx['frame_ev'] = rng.random() < 0.9
    if tx is not None:
        tx['fcs'] = rng.choice((16, 32))
        tx['idle'] = rng.choice(('flags', 'ones'))
        tx['min_flags'] = rng.choice((1, 1, 2, 3, 4, 15))
        tx['frame_ev'] = rng.random() < 0.9


# --- maps ---------------------------------------------------------------------

def gen_map(mapspec, sc, rng):
    style = mapspec.get('style', 'explicit')
    out = []
    if style == 'explicit':
        return out
    if style == 'mixed464':
        # per highway: 1 x 32, 4 x 8, 8 x 4, 16 x 2 slots (the sizing rule's map)
        c = 0
        for h in range(sc.H):
            slots = list(range(sc.S))
            rng.shuffle(slots)
            for width, count in ((32, 1), (8, 4), (4, 8), (2, 16)):
                for _ in range(count):
                    mine = sorted(slots[:width])
                    del slots[:width]
                    out.append({'chan': c, 'hwy': h, 'slots': [(s, 0xFF) for s in mine]})
                    c += 1
        return out
    if style == 'twoslot':
        per = sc.S // 2
        for h in range(sc.H):
            slots = list(range(sc.S))
            if mapspec.get('shuffle', True):
                rng.shuffle(slots)
            for i in range(per):
                c = h * per + i
                if c >= sc.C:
                    break
                mine = sorted(slots[2 * i:2 * i + 2])
                out.append({'chan': c, 'hwy': h, 'slots': [(s, 0xFF) for s in mine]})
        return out
    if style == 'even':
        # n channels of w slots each, filling highways in order
        # from slot first on (default 0)
        w = mapspec['width']
        n = mapspec.get('channels', sc.C)
        mask = parse_mask(mapspec.get('mask', 0xFF))
        first = mapspec.get('first', 0)
        c = 0
        for h in range(sc.H):
            for i in range((sc.S - first) // w):
                if c >= n:
                    return out
                out.append({'chan': c, 'hwy': h,
                            'slots': [(first + i * w + k, mask) for k in range(w)]})
                c += 1
        return out
    if style == 'random':
        lo, hi = mapspec.get('channels', [3, 8])
        n = min(rng.randint(lo, hi), sc.C)
        hwys = mapspec.get('highways', list(range(sc.H)))
        hwys = [h for h in hwys if h < sc.H]
        free = {h: list(range(sc.S)) for h in hwys}
        for h in free:
            rng.shuffle(free[h])
        chans = list(range(n)) if mapspec.get('sequential') else rng.sample(range(sc.C), n)
        widths = mapspec.get('widths', [1, 1, 2, 2, 3, 4, 5, 8])
        nx56 = mapspec.get('nx56', 0.2)
        odd = mapspec.get('odd_mask', 0.1)
        for c in chans:
            width = rng.choice(widths)
            cand = [h for h in hwys if len(free[h]) >= width]
            if not cand:
                continue
            h = rng.choice(cand)
            mine = [free[h].pop() for _ in range(width)]
            r = rng.random()
            mask = 0x7F if r < nx56 else rng.randint(1, 254) if r < nx56 + odd else 0xFF
            out.append({'chan': c, 'hwy': h, 'slots': [(s, mask) for s in sorted(mine)]})
        return out
    raise CaseError('unknown map style %s' % style)


def apply_change(sc, item):
    """item: {frame, dir: rx|tx|both, hwy, set: [{chan, slots, mask}]}"""
    frame = item['frame']
    if not 1 <= frame < sc.nframes:
        raise CaseError('map change frame %d out of range' % frame)
    dirs = ('rx', 'tx') if item.get('dir', 'both') == 'both' else (item['dir'],)
    sets = {}
    hwy = item.get('hwy')
    for s in item['set']:
        c = s['chan']
        slots = parse_slots(s['slots'], parse_mask(s.get('mask', 0xFF)))
        sets[c] = slots
        if hwy is None:
            hwy = sc.chans[c]['hwy']
        if sc.chans[c]['hwy'] != hwy:
            raise CaseError('map change moves channel %d to another highway' % c)
    for d in dirs:
        tl = sc.rx_map if d == 'rx' else sc.tx_map
        dsets = {c: v for c, v in sets.items() if sc.chans[c][d] is not None}
        if dsets:
            try:
                tl.change(hwy, frame, dsets)
            except ValueError as e:
                raise CaseError(str(e))
            sc.changes.append((frame, hwy, d))


def gen_map_changes(spec, sc, rng):
    """Seeded changes: swap slot sets of two same-width channels on a highway
    ('swap'), move a channel to free slots ('move') or change its width."""
    n = spec.get('count', 10)
    first = spec.get('first', sc.lead + 2)
    last = spec.get('last', sc.lead + sc.traffic - 2)
    kind = spec.get('kind', 'swap')
    hwys = sorted(set(o['hwy'] for o in sc.chans.values()))
    pairs = [(f, h) for f in range(first, last) for h in hwys]
    rng.shuffle(pairs)
    pairs = sorted(pairs[:min(len(pairs), 3 * n)])
    cur = {d: {c: list(o['slots'] if d == 'rx' else o['tx_slots'])
               for c, o in sc.chans.items() if o[d] is not None} for d in ('rx', 'tx')}
    items = []
    for frame, h in pairs:
        if len(items) == n:
            break
        d = spec.get('dir', 'both')
        if d == 'random':
            d = rng.choice(['both', 'both', 'rx', 'tx'])
        dirs = ('rx', 'tx') if d == 'both' else (d,)
        on_h = [c for c, o in sc.chans.items() if o['hwy'] == h and
                all(c in cur[x] for x in dirs) and
                all(cur[x][c] == cur[dirs[0]][c] for x in dirs)]
        if not on_h:
            continue
        view = cur[dirs[0]]
        k = kind if kind != 'mixed' else rng.choice(['swap', 'move', 'width'])
        sets = None
        if k == 'swap':
            by_w = {}
            for c in on_h:
                by_w.setdefault(len(view[c]), []).append(c)
            pairs = [v for v in by_w.values() if len(v) >= 2]
            if pairs:
                a, b = rng.sample(rng.choice(pairs), 2)
                sa = [(s, m) for (s, _), (_, m) in zip(view[b], view[a])]
                sb = [(s, m) for (s, _), (_, m) in zip(view[a], view[b])]
                sets = {a: sa, b: sb}
        if sets is None:
            used = set(s for x in dirs for c, sl in cur[x].items()
                       if sc.chans[c]['hwy'] == h for s, _ in sl)
            free = [s for s in range(sc.S) if s not in used]
            c = rng.choice(on_h)
            w = len(view[c])
            if k == 'width':
                w = max(1, min(w + rng.choice([-1, 1]), 8))
            pool = free + [s for s, _ in view[c]]
            if len(pool) >= w and free:
                mine = sorted(rng.sample(pool, w))
                mask = view[c][0][1] if rng.random() < 0.7 else rng.choice([0xFF, 0x7F])
                sets = {c: [(s, mask) for s in mine]}
        if not sets:
            continue
        for x in dirs:
            for c, v in sets.items():
                cur[x][c] = v
        items.append({'frame': frame, 'hwy': h, 'dir': d,
                      'set': [{'chan': c, 'slots': [[s, m] for s, m in v]}
                              for c, v in sets.items()]})
    if len(items) < n:
        raise CaseError('only %d of %d map changes found room' % (len(items), n))
    return items


# --- frames -------------------------------------------------------------------

def _pick(v, rng):
    if isinstance(v, list):
        return rng.randint(v[0], v[1])
    return v


def rx_frames(o, gen, sc, rng):
    """Normalised receive frame specs for one channel."""
    rx = o['rx']
    fcs = rx['fcs']
    explicit = rx.get('frames')
    out = []
    if explicit is not None:
        for f in explicit:
            out.append(norm_rx_frame(f, fcs, rng))
        return out
    g = rx.get('gen', gen)
    if not g:
        return out
    cap = sc.rx_cap.get(o['chan'])
    if cap is None:
        return out
    for phase in (g if isinstance(g, list) else [g]):
        if rng.random() >= phase.get('share', 1.0):
            phase = phase.get('otherwise')
            if phase is None:
                continue
        lo_f, hi_f = phase.get('window', [sc.lead, sc.lead + sc.traffic])
        if phase.get('span'):
            # one frame from the start of the window to about its end
            n = int((cap[hi_f] - cap[lo_f]) / 8 / 1.06) - fcs // 8 - 2
            if n >= 1:
                out.append(norm_rx_frame({'len': n, 'start_frame': lo_f,
                                          'payload': phase.get('payload', 'random')}, fcs, rng))
            continue
        out.extend(rx_phase(phase, fcs, cap, lo_f, hi_f, rng))
    return out


def rx_phase(g, fcs, cap, lo_f, hi_f, rng):
    out = []
    budget = (cap[hi_f] - cap[lo_f]) * g.get('fill', 1.0)
    count = g.get('count')
    used = 0
    k = 0
    while True:
        if count is not None and k >= count:
            break
        f = {'len': _pick(g.get('len', [1, 64]), rng), 'payload': g.get('payload', 'random'),
             'flags': _pick(g.get('flags', 1), rng)}
        if rng.random() < g.get('share_zero', 0):
            f['share_zero'] = True
        if rng.random() < g.get('idle_ones', 0):
            f['idle_ones'] = rng.randint(7, 24)
        err = g.get('errors', {})
        r = rng.random()
        acc = 0
        for kind in ('abort', 'bad_fcs', 'non_octet'):
            acc += err.get(kind, 0)
            if r < acc:
                if kind == 'abort':
                    f['abort_after'] = rng.randint(0, max(0, f['len']))
                elif kind == 'bad_fcs':
                    f['bad_fcs'] = True
                else:
                    f['extra_bits'] = rng.randint(1, 7)
                break
        if k == 0:
            f['start_frame'] = g.get('start_frame', lo_f)
        if k > 0 and g.get('gap_frames'):
            f['gap_frames'] = g['gap_frames']
        nf = norm_rx_frame(f, fcs, rng)
        cost = est_bits(nf, fcs)
        if used + cost > budget:
            # shorten the last frame to fit, if it stays within the length range
            room = budget - used - 8 * (nf['flags'] + 1) - 16
            lmin = g.get('len', [1, 64])[0] if isinstance(g.get('len'), list) else 1
            n_oct = int(room / 8.2) - fcs // 8
            if g.get('clip', True) and n_oct >= lmin and nf['abort_after'] is None \
                    and not nf['extra_bits']:
                f['len'] = n_oct
                nf = norm_rx_frame(f, fcs, rng)
                cost = est_bits(nf, fcs)
                if used + cost <= budget:
                    out.append(nf)
            break
        used += cost
        out.append(nf)
        k += 1
    return out


def est_bits(nf, fcs):
    w = hdlc.LineWriter()
    w.frame_body(nf['payload'], fcs, nf['extra_bits'], nf['bad_fcs'], nf['abort_after'],
                 nf['raw_bits'])
    return len(w) + 8 * nf['flags'] + (8 if nf['abort_after'] is not None else 0) + \
        nf['idle_ones']


def norm_rx_frame(f, fcs, rng):
    if isinstance(f, str):
        f = {'payload': 'hex:' + f}
    length = f.get('len', 16)
    payload = make_payload(f.get('payload', 'random'), length, rng, fcs)
    extra = f.get('extra_bits', 0)
    if isinstance(extra, int):
        extra = tuple(rng.getrandbits(1) for _ in range(extra))
    raw = f.get('raw_bits')
    if isinstance(raw, int):
        raw = [rng.getrandbits(1) for _ in range(raw)]
        # never a flag or abort inside the raw bits: they are stuffed like data
    return {'payload': payload, 'extra_bits': tuple(extra), 'bad_fcs': bool(f.get('bad_fcs')),
            'abort_after': f.get('abort_after'), 'raw_bits': raw,
            'flags': max(1, int(f.get('flags', 1))), 'share_zero': bool(f.get('share_zero')),
            'idle_ones': int(f.get('idle_ones', 0)), 'start_frame': f.get('start_frame'),
            'gap_frames': f.get('gap_frames')}


def tx_frames(o, explicit, gen, sc, rng, own=True):
    tx = o['tx']
    out = []
    if explicit is not None:
        for f in explicit:
            if isinstance(f, str):
                out.append(bytes.fromhex(f))
            else:
                out.append(make_payload(f.get('payload', 'random'), f.get('len', 16), rng,
                                        tx['fcs']))
            if not 1 <= len(out[-1]) <= hdlc.MAX_COUNT:
                raise CaseError('transmit frame of %d octets' % len(out[-1]))
        return out
    g = (tx.get('gen') or gen) if own else gen
    if not g:
        return out
    cap = sc.tx_cap.get(o['chan'])
    if cap is None:
        return out
    for phase in (g if isinstance(g, list) else [g]):
        if rng.random() >= phase.get('share', 1.0):
            phase = phase.get('otherwise')
            if phase is None:
                continue
        lo_f, hi_f = phase.get('window', [sc.lead, sc.lead + sc.traffic])
        if phase.get('span'):
            n = int((cap[hi_f] - cap[lo_f]) / 8 / 1.06) - tx['fcs'] // 8 - 2
            if n >= 1:
                out.append(make_payload(phase.get('payload', 'random'), n, rng, tx['fcs']))
            continue
        out.extend(tx_phase(phase, tx, cap, lo_f, hi_f, rng))
    return out


def tx_phase(g, tx, cap, lo_f, hi_f, rng):
    out = []
    budget = (cap[hi_f] - cap[lo_f]) * g.get('fill', 0.9)
    count = g.get('count')
    used = 0
    mf = max(1, tx['min_flags'])
    while count is None or len(out) < count:
        length = max(1, _pick(g.get('len', [1, 64]), rng))
        payload = make_payload(g.get('payload', 'random'), length, rng, tx['fcs'])
        cost = tx_bits(payload, tx['fcs']) + 8 * mf
        if used + cost > budget:
            lmin = g['len'][0] if isinstance(g.get('len'), list) else 1
            n_oct = int((budget - used - 8 * mf - 16) / 8.2) - tx['fcs'] // 8
            if g.get('clip', True) and n_oct >= max(1, lmin):
                payload = make_payload(g.get('payload', 'random'), n_oct, rng, tx['fcs'])
                if used + tx_bits(payload, tx['fcs']) + 8 * mf <= budget:
                    out.append(payload)
            break
        used += cost
        out.append(payload)
    return out


def tx_bits(payload, fcs):
    """Line bits of one transmitted frame without flags."""
    return len(hdlc.stuff_bytes(bytes(payload) + hdlc.fcs_octets(payload, fcs))[0])


# --- pools ----------------------------------------------------------------------

def max_slots(tl):
    """{chan: most slots it holds in any map version}"""
    best = {}
    for vers in tl.versions.values():
        for _, tab in vers:
            n = {}
            for e in tab:
                if e:
                    n[e[0]] = n.get(e[0], 0) + 1
            for ch, k in n.items():
                best[ch] = max(best.get(ch, 0), k)
    return best


def allocate_pools(sc):
    for d, tl in (('rx', sc.rx_map), ('tx', sc.tx_map)):
        base = 0
        widest = max_slots(tl)
        for c, o in sorted(sc.chans.items()):
            cfg = o[d]
            if cfg is None:
                continue
            units = cfg.get('units')
            if units is None:
                units = rule_units(widest.get(c, 0))
            units = min(units, 1024)
            cfg['units'] = units
            cfg['base'] = base
            base += units
        if base > sc.units_total:
            raise CaseError('%s pools need %d units, %d exist' % (d, base, sc.units_total))
