# Reference model entry: a case and a configuration in, stim/ and expect/
# out (formats of verification.rst, "Files between the model and the harness").
import json
import os

import cases
import enable
import expect
import hostmem
import hostprog
from tdm import write_hex


class Generated:
    pass


def model(name, config, raw=None):
    """Run the model in memory; returns everything gen writes. raw: the case
    as loaded, if not from its file."""
    sc = cases.expand(name, config, raw)
    timelines, tx_events = expect.tx_expect(sc)
    if sc.loopback:
        for c, o in sc.chans.items():
            if o['rx'] and o['tx'] and o['slots'] != o['tx_slots']:
                raise cases.CaseError('loopback needs equal maps')
        line, _ = expect.synth_tx_lines(sc, timelines)
        intents = {}
        stim = {h: bytearray(b'\xff' * sc.S) for h in range(sc.H)}
    else:
        line, _, intents = expect.rx_line(sc)
        stim = line
    for sub in sc.rx_substitute:
        # a frame boundary near a loss of alignment has no certain outcome
        a = min(sub['frames']) - 1
        b = max(sub['frames']) + sub.get('count', 1) + 1
        for c, its in intents.items():
            if sc.rx_hwy.get(c) != sub['hwy']:
                continue
            cap = sc.rx_cap[c]
            for it in its:
                fs, fe = expect.frame_at(cap, it['start']), expect.frame_at(cap, it['end'])
                if a <= fs <= b or a <= fe <= b:
                    raise cases.CaseError('channel %d: frame boundary near the not-aligned '
                                          'frames %d..%d' % (c, a, b))
    if sc.hw_reset:
        expect.restart_gap(sc, intents)
    hostmem.check_windows(sc, intents, timelines)
    rx_cmds = expect.resolve_rx_cmds(sc, intents)
    enable.check_rx(sc, intents, rx_cmds)
    cuts = {}
    unsure = {}
    decoded, streams = expect.decode_rx(sc, line, rx_cmds, cuts=cuts, unsure=unsure)
    alt = None
    # timing variant: aborts cut frames later, commands behind a stop start later
    if sc.rx_substitute or sc.rx_ff or any(op in ('abort', 'stop') for v in rx_cmds.values()
                               for _, op, _ in v):
        alt, _ = expect.decode_rx(sc, line, rx_cmds, shift=0.25, subst_alt=True)
    rings, rx_events = expect.rx_expect(sc, decoded, alt, cuts, unsure)
    events = rx_events + tx_events
    if sc.load_window:
        sc.window_us = expect.load_window(sc, intents, timelines)
        if sc.window_us is None:
            raise cases.CaseError('load_window: no time with every channel loaded both ways')
    prog, plus, layout = hostprog.build(sc, rings, timelines, events)
    g = Generated()
    g.sc, g.timelines, g.stim, g.rx_line, g.intents = sc, timelines, stim, line, intents
    g.rings, g.events, g.prog, g.plus, g.layout = rings, events, prog, plus, layout
    g.rx_cmds, g.rx_streams = rx_cmds, streams
    return g


def rx_line_text(e):
    text = '%d %08x %s' % (e['index'], e['status'], e['data'].hex())
    if e['loose'] is not None:
        text += ' prefix %d' % e['loose']
    return text.rstrip()


def write(g, outdir):
    sc = g.sc
    stim = os.path.join(outdir, 'stim')
    exp = os.path.join(outdir, 'expect')
    os.makedirs(stim, exist_ok=True)
    os.makedirs(exp, exist_ok=True)
    os.makedirs(os.path.join(outdir, 'out'), exist_ok=True)
    for h in range(sc.H):
        write_hex(os.path.join(stim, 'hwy%d.hex' % h), g.stim[h])
    with open(os.path.join(stim, 'prog.txt'), 'w') as fh:
        fh.write('\n'.join(g.prog) + '\n')
    with open(os.path.join(stim, 'plusargs.txt'), 'w') as fh:
        fh.write('\n'.join(g.plus) + '\n')
    if sc.service_cycles:
        with open(os.path.join(stim, 'feed.txt'), 'w') as fh:
            fh.write('# descriptors the host service gives: dir, channel, n, word 0, word 1\n')
            for d, c, n, w0, w1 in g.layout['feed']:
                fh.write('%s %d %d %08x %08x\n' % (d, c, n, w0, w1))
    rx_chans = []
    for c, epochs in sorted(g.rings.items()):
        rx_chans.append(c)
        with open(os.path.join(exp, 'rx_ch%d.txt' % c), 'w') as fh:
            fh.write('# receive ring of channel %d: index, status word, data\n' % c)
            for e in epochs[-1]:
                fh.write(rx_line_text(e) + '\n')
    tx_chans = {}
    for c, tl in sorted(g.timelines.items()):
        tx_chans[c] = {'fcs': tl.tx['fcs'], 'min_flags': tl.mf}
        with open(os.path.join(exp, 'tx_ch%d.txt' % c), 'w') as fh:
            fh.write('# transmit frames of channel %d, payload without FCS\n' % c)
            for line in expect.tx_items_lines(tl, post_items(g, tl)):
                fh.write(line + '\n')
    if sc.hw_reset:
        hw = write_pre_reset(g, exp)
    with open(os.path.join(exp, 'events.txt'), 'w') as fh:
        fh.write('# expected events: type dir chan info\n')
        for ev in sorted(g.events, key=lambda e: (expect.event_key(e), e[4])):
            fh.write('%d %d %d %s\n' % (ev[0], ev[1], ev[2], expect.info_text(ev[3])))
    info = {'case': sc.name, 'config': sc.config, 'H': sc.H, 'S': sc.S,
            'nframes': sc.nframes, 'rx_chans': rx_chans,
            'tx_chans': {str(c): v for c, v in tx_chans.items()},
            'tx_map': {str(h): [[f0, [list(e) if e else None for e in tab]]
                                for f0, tab in vers]
                       for h, vers in sc.tx_map.versions.items()},
            'rx_close': {} if sc.loopback else {
                str(c): [list(expect.line_position(sc, c, e['end']))
                         for es in (epochs[-1:] if sc.hw_reset else epochs) for e in es]
                for c, epochs in sorted(g.rings.items())},
            'rx_hwy': {str(c): h for c, h in sc.rx_hwy.items()},
            'events': sc.events_mode, 'events_ignore': [list(x) for x in sc.events_ignore],
            'cmd_order': sc.cmd_order,
            'rx_rearm': {str(c): n for c, n in sc.rx_lap.items()},
            'targets': targets(g)}
    if sc.hw_reset:
        info['hw_reset'] = hw
    if sc.loss_accounting:
        # frames LOST, cut by OVERRUN or aborted by UNDERRUN where the timing decides, each
        # one an event written or counted (mdh_check.check_accounting)
        info['loss_accounting'] = True
        info['rx_fcs'] = {str(c): sc.chans[c]['rx']['fcs'] for c in rx_chans}
    if sc.source_drops:
        # events a highway's pending flag may drop (it keeps the newest state): each one
        # written, or counted in OVERFLOW and EQ_LOST (mdh_check.check_accounting)
        info['source_drops'] = sc.source_drops
    if sc.tx_spread:
        # a channel mapped on several highways: its own line is not checked
        info['tx_unchecked'] = [sc.tx_spread['chan']]
    if sc.bus_errors or sc.event_error_entries:
        # a channel that got ERR: counts the documents leave open (expect.py, bus errors)
        info['rx_bounds'] = {str(c): list(v) for c, v in sc.rx_bounds.items()}
        info['tx_bounds'] = {str(c): v for c, v in sc.tx_bounds.items()}
        info['tx_wb_bounds'] = {str(c): list(v) for c, v in sc.tx_wb_bounds.items()}
        info['ev_bounds'] = sc.ev_bounds
        info['event_holes'] = len(sc.event_error_entries)
        # FRAME_DONEs fenced on failed or cancelled writes: more holes (check_fence_figures)
        info['ev_fence'] = sc.ev_fence
        info['bus_error_count'] = len(sc.bus_errors)
    if sc.underruns or sc.line_downs or sc.bus_errors or sc.tx_abort_at or sc.enable_off:
        # transmit write-backs (out/status_wr.txt 't' lines): every frame sent or
        # aborted by underrun returns its descriptor, in ring order, OWN = 0 and
        # bits [30:24] = 0 (only byte 3 is written)
        if any(it.get('wb_maybe') for tl in g.timelines.values() for it in tl.out):
            raise cases.CaseError('checked write-backs and an abort and reset back to back')
        info['tx_wb'] = {str(c): [it['index'] for it in tl.out if it['wb']]
                         for c, tl in sorted(g.timelines.items())}
    if sc.line_downs or sc.tx_abort_at or sc.enable_off:
        # frames cut by a line loss or an abort command (frame number on the
        # line, first bit after its opening flag, octets before the abort) and
        # frames that must not start before a channel bit (line or channel back)
        info['tx_cut'] = {str(c): v for c, v in sorted(sc.tx_cut.items())}
        info['tx_not_before'] = {str(c): v for c, v in sorted(sc.tx_not_before.items())}
    if sc.tx_ones:
        # line bytes sent while CTRL.ENABLE = 0: all ones on every slot (registers.rst, CTRL)
        info['tx_ones'] = {str(h): v for h, v in sorted(sc.tx_ones.items())}
    if sc.underruns:
        # an underrun's abort follows the octets that were in the pool: 4 * word
        info['tx_abort_prefix'] = {
            str(c): {str(n): bytes(it['payload'][:it['prefix']]).hex()
                     for n, it in enumerate(tl.out) if 'prefix' in it}
            for c, tl in sorted(g.timelines.items()) if any('prefix' in it for it in tl.out)}
    with open(os.path.join(exp, 'check.json'), 'w') as fh:
        json.dump(info, fh)


def post_items(g, tl):
    """Transmit items the exact check covers: after a hardware reset, those
    of the rings set up by the restart."""
    if not g.sc.hw_reset:
        return tl.out
    return [it for it in tl.out if it['epoch'] == tl.epoch]


def write_pre_reset(g, exp):
    """What the documents promise of the frames before rst_ni: a receive
    descriptor returned before the reset carries its whole frame (status after
    data), and returned descriptors come in ring order, so the receive ring as
    it stands at the reset (out/pre_rx_ch<c>.txt) is a prefix of
    expect/pre_rx_ch<c>.txt, with at least the frames closed four frames
    (twice the latency target) before the reset. A frame on the transmit line
    before the reset is one of the ring's, in order: the line up to the frame
    holding the reset decodes to a prefix of expect/pre_tx_ch<c>.txt, with no
    error, and at least the frames the model ends eight frames before it."""
    sc = g.sc
    hw = {'pre_rx_min': {}, 'pre_tx_min': {}}
    for c, epochs in sorted(g.rings.items()):
        cap = sc.rx_cap[c]
        r = sc.rst_frame[sc.rx_hwy[c]]
        with open(os.path.join(exp, 'pre_rx_ch%d.txt' % c), 'w') as fh:
            fh.write('# receive ring of channel %d before the reset: a prefix of these\n' % c)
            for e in epochs[-2]:
                fh.write(rx_line_text(e) + '\n')
        hw['pre_rx_min'][str(c)] = sum(1 for e in epochs[-2] if e['end'] < cap[r - 4])
    for c, tl in sorted(g.timelines.items()):
        r = sc.rst_frame[sc.tx_hwy[c]]
        pre = [it for it in tl.out if it['epoch'] < tl.epoch and not it.get('cut')]
        with open(os.path.join(exp, 'pre_tx_ch%d.txt' % c), 'w') as fh:
            fh.write('# transmit frames of channel %d before the reset: a prefix of these\n' % c)
            for line in expect.tx_items_lines(tl, pre):
                fh.write(line + '\n')
        hw['pre_tx_min'][str(c)] = sum(1 for it in pre if it['e'] < tl.cap[max(0, r - 8)])
    return hw


def targets(g):
    """The case's targets; with held reads or line-downs also the UNDERRUN
    count the model expects, with held reads the holds that must have fired."""
    t = dict(g.sc.targets)
    for key, rule in hostmem.targets(g).items():
        t.setdefault(key, rule)
    if g.sc.underruns or g.sc.line_downs or g.sc.enable_off:
        n = sum(1 for ev in g.events if ev[0] == expect.EV_UNDERRUN)
        t.setdefault('underrun', '==%d' % n)
    if g.sc.underruns:
        t.setdefault('holds_fired', '==%d' % len(g.sc.underruns))
    rearms = sum(len(tl.tx['rearm_frames']) for tl in g.timelines.values()) + \
        sum(g.sc.rx_lap.values())
    if rearms:
        t.setdefault('rearms', '==%d' % rearms)
    holes = len(g.sc.event_error_entries)
    if g.sc.ev_fence:
        # the hole figures depend on the writes that failed or were cancelled: the checker
        # relates them (mdh_check.check_fence_figures)
        return t
    if g.sc.bus_errors or holes:
        # each injected ERR reaches the master once (an ERR it never saw is given again); the
        # event writes that got ERR are holes that EQ_PROD passes and EQ_LOST counts
        t.setdefault('bus_errors', '==%d' % (len(g.sc.bus_errors) + holes))
        t.setdefault('ev_err_slots', '==%d' % holes)
        t.setdefault('eq_prod_gap', '==0')
    if holes:
        t.setdefault('eq_lost', '==%d' % holes)
        t.setdefault('irq_bus_err', '==1')
    return t


def generate(name, config, outdir):
    g = model(name, config)
    write(g, outdir)
    return g
