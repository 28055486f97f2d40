# Expected results from a scenario: receive line streams (the far-end
# transmitter), receive rings by decoding the line bit by bit, transmit frame
# sequences, and the expected event multiset.
import bisect
import copy

import hdlc
from cases import CaseError, clk_stop_us, pulse_us, tx_bits
from tdm import demap, map_lines

EV_FRAME_DONE, EV_RING_EMPTY, EV_UNDERRUN, EV_LOST, EV_BUS_ERR, EV_CMD_DONE, \
    EV_MAP_SWAPPED, EV_LOA, EV_CLK_LOSS, EV_TXF_UFL, EV_OVERFLOW = range(1, 12)
OPS = {'start': 1, 'stop': 2, 'abort': 3, 'reset': 4, 'kick': 5}
DIRS = {'rx': 0, 'tx': 1}
BUS_ERR_INFO = {'data': 0, 'desc': 1, 'status': 2}   # registers.rst, BUS_ERR INFO [1:0]


def frame_at(cap, index):
    """Line frame holding channel bit index."""
    return max(0, bisect.bisect_right(cap, index) - 1)


def frame_time(cap, index):
    """Fractional line frame of a channel bit index."""
    f = frame_at(cap, index)
    if f + 1 < len(cap) and cap[f + 1] > cap[f]:
        return f + (index - cap[f]) / (cap[f + 1] - cap[f])
    return float(f)


def ring_index(sc, n):
    """Ring index of a channel's n-th descriptor: a host ring of sc.ring entries wraps;
    otherwise the ring holds one descriptor per frame."""
    return n % sc.ring if sc.ring else n


def chan_time_us(sc, cap, h, index):
    """Time of a channel bit index on highway h, at the frame's mean bit rate."""
    t = frame_time(cap, index)
    f = int(t)
    return pulse_us(sc, h, f) + (t - f) * (pulse_us(sc, h, f + 1) - pulse_us(sc, h, f))


def load_window(sc, intents, timelines):
    """Loaded window (us): from the latest first frame start to the earliest last frame
    end over every channel and direction with frames, so that every channel carries
    traffic in both directions throughout; None if it is empty."""
    rx = [(sc.rx_cap[c], sc.rx_hwy[c], its[0]['start'], its[-1]['end'])
          for c, its in intents.items() if its]
    tx = [(tl.cap, sc.tx_hwy[c], tl.out[0]['s'], tl.out[-1]['e'])
          for c, tl in timelines.items() if tl.out]
    if not rx or not tx:
        return None
    first = max(chan_time_us(sc, cap, h, s) for cap, h, s, _ in rx + tx)
    last = min(chan_time_us(sc, cap, h, e) for cap, h, _, e in rx + tx)
    return (first, last) if first < last else None


def margin_bits(cap, f, frames=2):
    f = min(max(f, 0), len(cap) - 1 - frames)
    return cap[f + frames] - cap[f]


# --- receive line ------------------------------------------------------------------

def build_rx_stream(sc, o):
    """One channel's receive line stream and what each frame should decode to."""
    rx = o['rx']
    fcs = rx['fcs']
    cap = sc.rx_cap[o['chan']]
    w = hdlc.LineWriter()
    flags_idle = rx['idle'] == 'flags'
    tf = 0

    def fill_to(target, tf):
        if len(w) >= target:
            return tf
        if flags_idle:
            w.flags(-(-(target - len(w)) // 8))
            return 1
        w.ones(target - len(w))
        return 0

    tf = fill_to(cap[sc.lead], tf)
    intents = []
    for nf in rx['frames']:
        if nf['start_frame'] is not None:
            tf = fill_to(cap[nf['start_frame']], tf)
        elif nf['gap_frames'] and intents:
            f_end = frame_at(cap, intents[-1]['end'])
            tf = fill_to(cap[min(f_end + 1 + nf['gap_frames'], sc.nframes)], tf)
        if nf['idle_ones']:
            w.ones(nf['idle_ones'])
            tf = 0
        n = nf['flags'] - 1          # the flag just sent, or this one, is the first
        if tf == 0:
            w.flags(1)
        if n > 0:
            if nf['share_zero']:
                w.bits.extend((1, 1, 1, 1, 1, 1, 0) * n)
            else:
                w.flags(n)
        w.run = 0
        start = len(w)
        w.frame_body(nf['payload'], fcs, nf['extra_bits'], nf['bad_fcs'], nf['abort_after'],
                     nf['raw_bits'])
        if nf['abort_after'] is not None:
            w.ones(8)
            tf = 0
        else:
            w.flags(1)
            tf = 1
        intents.append({'start': start, 'end': len(w) - 1, 'want': intent_of(nf, fcs)})
    last = cap[sc.nframes]
    if intents and intents[-1]['end'] >= cap[sc.nframes - 1]:
        raise CaseError('channel %d: receive frames overrun the stimulus' % o['chan'])
    fill_to(last, tf)
    del w.bits[last:]
    return w.bits, intents


def intent_of(nf, fcs):
    """(kind, octets, tail bits) the frame should decode to, or None if silent."""
    if nf['raw_bits'] is not None:
        bits = list(nf['raw_bits'])
    elif nf['abort_after'] is not None:
        data = nf['payload'][:nf['abort_after']]
        return ('abort', bytes(data), 0) if data else None
    elif nf['extra_bits']:
        bits = hdlc.bytes_to_bits(nf['payload']) + list(nf['extra_bits'])
        v = hdlc.crc_bits(bits, fcs) ^ hdlc.MASK[fcs]
        if nf['bad_fcs']:
            v ^= 1
        bits += [(v >> i) & 1 for i in range(fcs)]
    else:
        fcs_b = bytearray(hdlc.fcs_octets(nf['payload'], fcs))
        if nf['bad_fcs']:
            fcs_b[0] ^= 1
        return ('close', bytes(nf['payload']) + bytes(fcs_b), 0)
    if not bits:
        return None
    n = len(bits) // 8
    return ('close', hdlc.bits_to_bytes(bits[:8 * n]), len(bits) % 8)


def rx_line(sc):
    """Receive stimulus per highway, with the streams and intents used."""
    streams = {}
    intents = {}
    for c, o in sc.chans.items():
        if o['rx'] is None or c not in sc.rx_cap:
            continue
        streams[c], intents[c] = build_rx_stream(sc, o)
    rng = sc.rng
    random_unused = any(o['rx'] and o['rx']['unused'] == 'random' for o in sc.chans.values())
    fill = (lambda h, f, s: rng.getrandbits(8)) if random_unused else None
    lines = map_lines(sc.rx_map, streams, sc.nframes, fill)
    return lines, streams, intents


# --- commands -----------------------------------------------------------------------

def after_prev(sc, cmd):
    """Frame of a command placed n frames after the previous command of its
    channel and direction in the case's list (0: back to back, the same
    program group)."""
    d = cmd.get('dir', 'rx')
    prev = None
    for x in sc.cmds:
        if x is cmd:
            break
        if x['chan'] == cmd['chan'] and x.get('dir', 'rx') == d:
            prev = x
    if prev is None or 'frame' not in prev:
        raise CaseError('%s %s on channel %d: after_prev without an earlier command'
                        % (d, cmd['op'], cmd['chan']))
    return prev['frame'] + cmd['after_prev']


NEAR_BITS = 2     # channel bits within which two commands of one program group may pass


def set_result(cmd, res):
    """RESULT of a command (architecture.rst, Commands): 0 done, 1 ended by a later abort or
    reset, 2 refused; a tuple lists the values allowed."""
    old = cmd.get('result', 0)
    if res == (0, 1) and old in (1, 2):
        return
    cmd['result'] = res


class RxCommands:
    """One receive channel's stream decoded with its commands as the command
    executor runs them (architecture.rst, Commands): per channel and direction the running
    command and at most one held. A stop runs from its token to the frame end
    it waits for; the command written behind it is held and applies `delay`
    bits after that end; one more is refused (RESULT 2). An abort or a reset
    ends the running stop and the held command (RESULT 1) and starts at once.
    Every other command completes at once in the model, but may still run
    when the next one of the same program group arrives. A kick is never
    held. With record, each command gets rx_done (stream index of its
    completion, None if ended) and result."""

    def __init__(self, bits, pooled, delay, record, margin):
        self.bits = bits
        self.rxr = hdlc.Receiver(hdlc.HUNT, record_pos=pooled)
        self.frames = []
        self.epoch = 0
        self.at = 0
        self.delay = delay
        self.record = record
        self.margin = margin
        self.stop_cmd = None      # the running stop that waits for its frame end
        self.stop_at = None       # where it was written
        self.held = None          # (op, cmd) held behind it
        self.apply_at = None
        self.group_at = None
        self.group = []           # commands written back to back at group_at
        self.last_end = None      # where the latest running stop completed
        self.last_abort = None    # (index, frame it closed) of the latest abort
        self.unsure = []          # ends of frames an abort closed right before a reset

    def _done(self, cmd, pos):
        if self.record:
            cmd['rx_done'] = pos

    def _result(self, cmd, res):
        if self.record:
            set_result(cmd, res)

    def _collect(self):
        self.frames.extend((self.epoch, fr) for fr in self.rxr.frames)
        self.rxr.frames = []

    def _apply(self, op, cmd, idx):
        r = self.rxr
        pends = op == 'stop' and r.state == hdlc.OPEN
        r.command(op, idx)
        self._collect()
        if op == 'reset':
            self.epoch += 1
        if pends:
            r.stopped_at = None
            self.stop_cmd = cmd
            self.stop_at = idx
            self._done(cmd, None)
        else:
            self._done(cmd, idx)

    def _stop_done(self, pos):
        self._done(self.stop_cmd, pos)
        self.stop_cmd = None
        self.last_end = pos
        if self.held is not None:
            self.apply_at = pos + self.delay

    def run_to(self, idx):
        r = self.rxr
        while True:
            r.run(self.bits, self.at, idx)
            self._collect()
            if self.stop_cmd is not None and r.state == hdlc.STOPPED and \
                    r.stopped_at is not None:
                self._stop_done(r.stopped_at)
            if self.apply_at is None or self.apply_at > idx:
                self.at = idx
                return
            # stopped since the stop's end: the bits up to apply_at are ignored
            self.at = self.apply_at
            self.apply_at = None
            op, cmd = self.held
            self.held = None
            self._apply(op, cmd, self.at)

    def _stop_end_probe(self, idx):
        """Where the running stop would end, looking one margin ahead, or None."""
        probe = copy.deepcopy(self.rxr)
        probe.run(self.bits, idx, min(len(self.bits), idx + self.margin))
        return probe.stopped_at if probe.state == hdlc.STOPPED else None

    def _end_running(self, idx):
        """A reset or an abort ends the running stop and the held command
        (architecture.rst, Commands): RESULT 1, unless the stop ends right then (both allowed)."""
        res = 1
        end = self._stop_end_probe(idx) if self.record else None
        if self.stop_at == idx and self.rxr.first < 0:
            # written right behind a stop that waits for the next flag of the idle
            # (no frame data): it may just have completed
            res = (0, 1)
        elif end is not None and (self.stop_at != idx or end - idx <= NEAR_BITS):
            raise CaseError('rx: a reset or abort lands near the end of the frame a '
                            'stop waits for')
        self._result(self.stop_cmd, res)
        if self.held is not None:
            self._result(self.held[1], res)
            self._done(self.held[1], None)
        self.stop_cmd = None
        self.held = None
        self.apply_at = None

    def _end_pending(self, idx):
        """A reset or abort at idx ends the pending stop and the commands behind it. A stop
        that would end within the margin may beat it: they then get that completion, which
        is returned (else None)."""
        end = None
        if self.record and (self.stop_cmd is not None or self.waiting):
            probe = copy.deepcopy(self.rxr)
            probe.run(self.bits, idx, min(len(self.bits), idx + self.margin))
            end = probe.stopped_at if probe.state == hdlc.STOPPED else None
            if self.stop_cmd is not None:
                self._done(self.stop_cmd, end)
            for _, x in self.waiting:
                self._done(x, None if end is None else end + self.delay)
        self.stop_cmd = None
        self.waiting = []
        self.apply_at = None
        return end

    def command(self, op, cmd, idx, cuts=None):
        self.run_to(idx)
        r = self.rxr
        if op == 'kick':
            self._result(cmd, 0)
            self._apply(op, cmd, idx)          # architecture.rst, Commands: never held, done at once
            return
        if self.record and self.last_end is not None and \
                0 <= idx - self.last_end < self.margin // 4:
            raise CaseError('rx %s right after a stop completed: held or not is open' % op)
        if idx != self.group_at:
            self.group_at, self.group = idx, []
        prior = self.group
        self.group = prior + [(op, cmd)]
        if self.stop_cmd is not None and op not in ('abort', 'reset'):
            # held, or started right after the stop: the same unless a third is refused
            end = self._stop_end_probe(idx) if self.record else None
            same = self.stop_at == idx and (self.rxr.first < 0 or end is None or
                                             end - idx > NEAR_BITS)
            if end is not None and not same or same and self.held is not None and \
                    self.rxr.first < 0:
                raise CaseError('rx %s near the end of the frame a stop waits for' % op)
            if self.held is None:
                self.held = (op, cmd)
                self._done(cmd, None)
                self._result(cmd, 0)
            else:
                self._result(cmd, 2)           # refused at once
                self._done(cmd, idx)
            return
        if op == 'reset':
            if cuts is not None and r.state == hdlc.OPEN and r.first >= 0:
                cuts.append({'epoch': self.epoch, 'first': r.first,
                             'octets': len(r.octets), 'at': idx})
        if op == 'reset':
            # written right behind them: they may still run (RESULT 1) or be done
            for _, x in prior:
                self._result(x, (0, 1))
        if self.stop_cmd is not None:
            self._end_running(idx)
        elif len(prior) >= 2 and op != 'reset':
            raise CaseError('rx: three commands back to back; the third may be held or refused')
        elif op == 'abort' and prior and prior[-1][0] == 'stop':
            self._result(prior[-1][1], (0, 1))
        if op == 'reset' and self.last_abort is not None and self.last_abort[0] == idx:
            # written right behind the abort: its frame's status may be dropped
            self.unsure.append(self.last_abort[1].end)
        n = len(self.frames)
        self._result(cmd, 0)
        self._apply(op, cmd, idx)
        if op == 'abort':
            self.last_abort = (idx, self.frames[-1][1]) if len(self.frames) > n else None

    def finish(self):
        self.run_to(len(self.bits))
        if self.record and (self.stop_cmd is not None or self.held is not None):
            raise CaseError('receive commands still pending at the end of the stimulus')
        return self.frames


ON_AFTER_US = 10.0      # a command on another highway's pulse: after the clock stopped,
ON_BEFORE_US = 1000.0   # and with its group's lines, waits included, done before it returns


def frame_in_stop(sc, c, h, tl, on):
    """Channel frame of a command written at pulse on['frame'] of highway on['hwy'] while
    highway h's clock is stopped: the channel stands at the start of the frame the stop is
    in (or before), so its line bits before the stop must be none."""
    t = pulse_us(sc, on['hwy'], on['frame'])
    for st in sc.clk_stops:
        t0 = clk_stop_us(sc, st)
        if st['hwy'] != h or not t0 + ON_AFTER_US < t < t0 + st['us'] - ON_BEFORE_US:
            continue
        f = st['frame']
        early = [s for s, e in enumerate(tl.table(h, f)) if e and e[0] == c and
                 8 * s < st.get('bit', 0)]
        if early:
            raise CaseError('channel %d has bits in frame %d before the clock stop' % (c, f))
        return f
    raise CaseError('command on channel %d at pulse %d of highway %d: not inside a clock stop '
                    'of highway %d' % (c, on['frame'], on['hwy'], h))


def stop_in_frame(sc, h, f):
    """Does a clock stop of highway h fall inside frame f (not before its pulse)?"""
    return any(st['hwy'] == h and st['frame'] == f and st.get('bit', 0) for st in sc.clk_stops)


def resolve_rx_cmds(sc, intents):
    """Per channel: sorted (line frame, op, cmd) for receive commands."""
    out = {}
    for cmd in sc.cmds:
        if cmd.get('dir', 'rx') != 'rx':
            continue
        c = cmd['chan']
        cap = sc.rx_cap[c]
        its = intents.get(c, [])
        if 'on' in cmd:
            f = frame_in_stop(sc, c, sc.rx_hwy[c], sc.rx_map, cmd['on'])
            # its events are timed inside the stop, after the setup's (0.5)
            cmd['ev_t'] = f + 0.6 if stop_in_frame(sc, sc.rx_hwy[c], f) else f - 0.4
        elif 'at_frame' in cmd:
            f = cmd['at_frame']
        elif 'during' in cmd:
            it = its[cmd['during']]
            f = frame_at(cap, it['start'] + int(cmd.get('at', 0.5) * (it['end'] - it['start'])))
            m = margin_bits(cap, f)
            if it['start'] + m > cap[f] or cap[f + 1] + m > it['end']:
                raise CaseError('rx %s on channel %d: frame %d too short for the margin'
                                % (cmd['op'], c, cmd['during']))
        elif 'after_prev' in cmd:
            f = after_prev(sc, cmd)
            m = margin_bits(cap, f)
            if any(cap[f] - m < x < cap[f + 1] + m for it in its for x in (it['start'], it['end'])):
                raise CaseError('rx %s on channel %d at frame %d: near a frame boundary'
                                % (cmd['op'], c, f))
        elif 'gap_after' in cmd:
            k = cmd['gap_after']
            a = its[k]['end']
            b = its[k + 1]['start'] if k + 1 < len(its) else cap[sc.nframes - 1]
            f = frame_at(cap, (a + b) // 2)
            m = margin_bits(cap, f)
            if a + m > cap[f] or cap[f + 1] + m > b:
                raise CaseError('rx %s on channel %d: gap after frame %d too short'
                                % (cmd['op'], c, k))
        else:
            raise CaseError('command needs at_frame, during or gap_after')
        cmd['frame'] = f
        out.setdefault(c, []).append((f, cmd['op'], cmd))
    for rf in sc.refills:
        its = intents.get(rf['chan'], [])
        if 'gap_after' in rf:
            k = rf['gap_after']
            cap = sc.rx_cap[rf['chan']]
            a = its[k]['end']
            b = its[k + 1]['start'] if k + 1 < len(its) else cap[sc.nframes - 1]
            f = frame_at(cap, (a + b) // 2)
            m = margin_bits(cap, f)
            if a + m > cap[f] or cap[f + 1] + m > b:
                raise CaseError('refill on channel %d: gap after frame %d too short'
                                % (rf['chan'], k))
            rf['frame'] = f
        elif 'at_frame' in rf:
            rf['frame'] = rf['at_frame']
    for v in out.values():
        v.sort(key=lambda x: x[0])
    return out


def decode_rx(sc, lines, rx_cmds, shift=0.0, subst_alt=False, cuts=None, unsure=None):
    """Decode the receive line as the engine sees it: frames per channel,
    each tagged with its epoch (resets start a new ring). cuts, if given,
    receives per channel the frames a reset cut in flight (dropped without
    status): epoch, first committed bit, octets completed, reset index.
    unsure, if given, receives per channel the ends of frames that an abort
    closed right before a reset (architecture.rst, Commands: its status may or may not be
    written)."""
    seen = {h: bytearray(buf) for h, buf in lines.items()}
    for sub in sc.rx_substitute:
        first = sub['frames'][1] if subst_alt and len(sub['frames']) > 1 else sub['frames'][0]
        buf = seen[sub['hwy']]
        a = first * sc.S
        b = (first + sub.get('count', 1)) * sc.S
        buf[a:b] = b'\xff' * (b - a)
    for sp in sc.rx_ff:
        # CTRL.ENABLE = 0: R0 issues every byte as 0xFF (enable.py)
        buf = seen[sp['hwy']]
        a, b = sp['alt'] if subst_alt else sp['span']
        b = min(b, len(buf))
        buf[a:b] = b'\xff' * max(0, b - a)
    chans = set(c for c, o in sc.chans.items() if o['rx'] is not None)
    streams = demap(sc.rx_map, seen, chans)
    result = {}
    for c in chans:
        bits = streams.get(c, b'')
        cap = sc.rx_cap.get(c)
        pooled = sc.chans[c]['rx']['desc_limit'] is not None
        if not rx_cmds.get(c) and not pooled:
            result[c] = [(0, fr) for fr in hdlc.decode_fast(bits)]
            continue
        # commands behind a pending stop: at the earliest right after its end,
        # in the timing variant one line frame later
        per = max(cap[i + 1] - cap[i] for i in range(sc.nframes))
        record = shift == 0.0 and not subst_alt
        run = RxCommands(bits, pooled, per if shift else 1, record, per)
        at = 0
        for f, op, cmd in rx_cmds.get(c, []):
            idx = cap[f] + int(shift * (cap[min(f + 1, sc.nframes)] - cap[f]))
            idx = max(at, min(idx, len(bits)))
            # a hardware reset takes the cut frame's pool words with it
            run.command(op, cmd, idx,
                        None if cuts is None or cmd.get('hw') else cuts.setdefault(c, []))
            at = idx
        result[c] = run.finish()
        if unsure is not None and run.unsure:
            unsure[c] = list(run.unsure)
        if record:
            for f, op, cmd in rx_cmds.get(c, []):
                pos = cmd.get('rx_done')
                cmd['done_f'] = None if pos is None else frame_time(cap, pos)
    return result, streams


# --- receive DMA: pool, descriptors, truncation ---------------------------------------

def pool_model(frames, o, sc, refill_idx):
    """Receive pool of one channel while its ring may be empty: returns
    per frame (stored octets, overrun) or None for LOST, and the stream
    positions of the ring-empty parks. The DMA is taken to drain at once
    while it holds a descriptor for the frame."""
    rx = o['rx']
    words = 4 * rx['units']     # pointers carry a lap bit: every word of the region is usable
    given = rx['desc_limit']
    refills = sorted(refill_idx)
    ri = 0
    fill = 0
    ordinal = 0
    out = []
    limit = rx['max_len'] or hdlc.MAX_COUNT
    for fr in frames:
        stored = 0
        ovr = False
        d = ordinal
        n_store = min(len(fr.octets), limit)
        events = [(fr.octet_pos[k], k) for k in range(0, n_store, 4)]
        for pos, k in events:
            while ri < len(refills) and refills[ri] <= pos:
                given = None
                fill = 0
                ri += 1
            if ovr:
                continue
            if given is None or d < given:
                stored = min(k + 4, n_store)
                continue
            # a new data word only if one word then stays free for the status
            if words - fill >= 2:
                fill += 1
                stored = min(k + 4, n_store)
            else:
                ovr = True
        while ri < len(refills) and refills[ri] <= fr.end:
            given = None
            fill = 0
            ri += 1
        if given is None or d < given:
            out.append((stored, ovr))
            ordinal += 1
        elif words - fill >= 1:
            fill += 1
            out.append((stored, ovr))
            ordinal += 1
        else:
            out.append(None)
    ends = [fr.end for fr, p in zip(frames, out) if p is not None]
    first = frames[0].first if frames else None
    return out, ring_parks(ends, first, rx['desc_limit'], [(r, True) for r in refill_idx])


def rx_stop_drained(frames, pool, o, refill_idx, pos):
    """A receive stop completes once the DMA has written the status of every
    frame in the pool (architecture, Commands: rp = wp; it waits while the ring
    is empty). Frames beyond the descriptors given wait in the pool for the
    refill, which gives every descriptor. Returns where the pool is drained
    for a stop whose engine stopped at pos, None if never."""
    given = o['rx']['desc_limit']
    refills = sorted(refill_idx)
    if given is None or any(r <= pos for r in refills):
        return pos
    stored = sum(1 for fr, p in zip(frames, pool) if p is not None and fr.end < pos)
    if stored <= given:
        return pos
    later = [r for r in refills if r > pos]
    return later[0] if later else None


def ring_parks(ends, first, owned0, kicks):
    """Receive ring-empty parks of one ring epoch (architecture, DMA engine,
    receive plan item 1): the DMA parks, and posts RING_EMPTY, each time it
    finds the head descriptor not owned, whether or not data are waiting: so
    once when the ring runs dry after the last owned descriptor's frame, and
    again for each kick that finds the ring still empty. ends: closing
    positions of the frames that get a descriptor, in ring order; first: the
    first frame's position (None: no frame); owned0: descriptors owned at
    first (None: one per frame); kicks: (position, refill), refill True when
    software gave the remaining descriptors. Returns the park positions."""
    n = len(ends)
    owned = n if owned0 is None else min(owned0, n)
    parks = []
    state = {'parked': False, 'consumed': 0, 'owned': owned, 'at': 0}
    kicks = sorted(kicks)
    ki = 0

    def kick(pos, refill):
        state['at'] = pos
        if refill:
            state['owned'] = n
        if state['parked']:
            # unparked and pushed: the kick makes the DMA fetch the head again
            state['parked'] = False
            if state['consumed'] >= state['owned']:
                parks.append(pos)
                state['parked'] = True

    if first is None or n == 0 and owned0 is None:
        return []
    if owned == 0:
        parks.append(first)                 # the first service finds no descriptor
        state['parked'] = True
    for end in ends:
        while ki < len(kicks) and kicks[ki][0] <= end:
            kick(*kicks[ki])
            ki += 1
        while state['consumed'] >= state['owned'] and ki < len(kicks):
            kick(*kicks[ki])                # the frame waits in the pool for the refill
            ki += 1
        if state['consumed'] >= state['owned']:
            break                           # never given a descriptor
        pos = max(end, state['at'])
        state['consumed'] += 1
        if state['consumed'] == state['owned']:
            parks.append(pos)               # the prefetch of the next one finds OWN = 0
            state['parked'] = True
    while ki < len(kicks):
        kick(*kicks[ki])
        ki += 1
    return parks


def sc_rx_cmds(sc, c):
    return [(cmd['frame'], cmd['op'], cmd) for cmd in sc.cmds
            if cmd['chan'] == c and cmd.get('dir', 'rx') == 'rx']


def cut_frame_park(sc, c, cut):
    """Stream position where a frame cut by a reset makes the DMA find the
    head descriptor not owned, or None. Its ring epoch holds no descriptor
    for it (one per expected frame); the engine requests after every word
    it completes while the fill is at least THRESH (architecture,
    Thresholds), so the first service comes with the THRESH-th word: the
    fetch finds OWN = 0 and the channel parks, RING_EMPTY (receive plan
    item 1, "whether or not data are waiting"). Fewer words: no service, no
    park. Raises where the reset's timing leaves it open."""
    rx = sc.chans[c]['rx']
    cap = sc.rx_cap[c]
    thresh = rx['thresh'] or min(16, rx['units'])
    need = 4 * thresh                       # octets that complete the THRESH-th word
    f = frame_at(cap, cut['at'])
    if cut['octets'] >= need + 1:
        span = max(1, cut['at'] - cut['first'])
        return cut['first'] + span * need // max(1, cut['octets'])
    # the reset lands later in its frame than the model's index: one frame
    # of the channel's bits (and one octet of hold-back) may still arrive
    late = margin_bits(cap, f, 1) // 8 + 1
    if cut['octets'] + late < need:
        return None
    raise CaseError('rx channel %d: a reset cuts a frame near its first service request'
                    % c)


def rx_epoch_parks(sc, c, epochs, n_epochs, err, cuts=()):
    """Ring-empty parks of a channel without a pool model: per ring epoch
    (a reset starts one, and clears the DMA state), the ring runs dry after
    its last frame; a kick that finds it dry parks again. An epoch with no
    frame of its own parks when a frame the reset cuts reaches THRESH
    words (cut_frame_park). A ring with spare descriptors never runs dry."""
    if sc.chans[c]['rx']['spare']:
        return []
    cap = sc.rx_cap[c]
    cmds = sorted(sc_rx_cmds(sc, c), key=lambda x: x[0])
    parks = []
    for e in range(n_epochs):
        if err and e == 0:
            continue                        # parked for the bus error, never dry
        ents = epochs.get(e, [])
        ends = [en['end'] for en in ents]
        dry_at = None
        if not ents:
            for cut in cuts:
                if cut['epoch'] == e:
                    dry_at = cut_frame_park(sc, c, cut)
        kicks = []
        epoch = 0
        for f, op, cmd in cmds:
            if op == 'reset':
                epoch += 1
                continue
            if epoch != e or op not in ('kick', 'start'):
                continue
            pos = cap[f] if cmd.get('rx_done') is None else cmd['rx_done']
            dry = bool(ends) and pos > ends[-1]
            if ends and abs(pos - ends[-1]) < margin_bits(cap, frame_at(cap, pos)):
                raise CaseError('rx %s on channel %d too close to the end of its ring' % (op, c))
            if dry_at is not None and pos > dry_at - margin_bits(cap, frame_at(cap, pos)):
                raise CaseError('rx %s on channel %d after its ring parked on a cut '
                                'frame: not modelled' % (op, c))
            if op == 'start':
                if dry:
                    raise CaseError('rx start on channel %d with its ring dry: a start '
                                    'unparks like a kick; not modelled' % c)
                continue
            kicks.append((pos, False))
        if dry_at is not None:
            parks.append(dry_at)            # parked until the reset; no kick in between
            continue
        first = ents[0]['end'] if ents else None
        parks += ring_parks(ends, first, None, kicks)
    return parks


# --- bus errors ------------------------------------------------------------------------
#
# One transfer of a channel and direction gets ERR (the memory's rule: its first access).
# architecture.rst (DMA engine) fixes what stops: the channel's error bit cancels its queued
# work and fenced writes, the DMA holds a current and a next descriptor only, status and
# write-back writes go out in order. What was still queued when the error came is timing: a
# status, write-back or event of a frame counts as certain only if it ended two line frames
# before the earliest time of the failing transfer. The check accepts every count in between.

def err_point(b, n, stored=None):
    """Frame index of the error (case 'frame', or 'at' a fraction of the n frames); a data
    error needs a frame with data."""
    if n == 0:
        raise CaseError('bus error on %s channel %d without frames' % (b['dir'], b['chan']))
    k = b['frame'] if 'frame' in b else min(n - 1, int(b['at'] * n))
    if b['kind'] == 'data' and stored is not None:
        k = next((i for i in list(range(k, n)) + list(range(k - 1, -1, -1)) if stored[i]), None)
        if k is None:
            raise CaseError('data error on channel %d: no frame with data' % b['chan'])
    if not 0 <= k < n:
        raise CaseError('bus error on %s channel %d: no frame %d' % (b['dir'], b['chan'], k))
    b['frame'] = k
    return k


def err_word(sc, b, words, limit=None):
    w = b.get('word', 0)
    if w == 'random':
        w = sc.err_rng.randrange(min(words, limit or words))
    if not 0 <= w < words:
        raise CaseError('data error on channel %d: word %d of %d' % (b['chan'], w, words))
    b['word'] = w
    return w


def rx_error_plan(sc, c, b, frames, buf):
    """Receive channel c with the error b, epoch 0 frames: ring entries kept (hi), the
    certain ones (lo), certain FRAME_DONEs, possible ring-empty park and LOST frames (the engine
    fills the pool the stopped DMA no longer drains; a frame finds no room only behind one
    that is not drained)."""
    rx = sc.chans[c]['rx']
    cap = sc.rx_cap[c]
    n = len(frames)
    stored = [min(hdlc.frame_fields(fr, rx['fcs'], rx['max_len'])['stored'], buf)
              for fr in frames]
    k = err_point(b, n, stored)

    def certain(t):
        return sum(1 for fr in frames
                   if fr.end + margin_bits(cap, frame_at(cap, fr.end)) <= t)

    plan = {'park': 0}
    # 'queued': the fewest and most status writes queued before the ERR (fenced_holes)
    if b['kind'] == 'data':
        # word w is on the bus only after its octets are on the line
        w = err_word(sc, b, (stored[k] + 3) // 4)
        plan['lo'] = plan['fd_lo'] = min(k, certain(frames[k].first + 32 * w))
        plan['hi'], first_lost = k, k + 1
        # frame k's data follow the completion that queued status k - 1
        plan['queued'] = (k, k + 1)
    elif b['kind'] == 'desc':
        # descriptor k is fetched once k - 1 is current: after frame k - 2's status word
        plan['lo'] = plan['fd_lo'] = min(k, certain(frames[k - 2].end)) if k >= 2 else 0
        plan['hi'], first_lost = k, max(k, 1)
        plan['queued'] = (max(0, k - 1), k)
    elif b['kind'] == 'status':
        # status writes go out in order: every earlier one was answered before this ERR
        plan['lo'] = plan['hi'] = k
        plan['fd_lo'] = min(k, certain(frames[k].end))
        first_lost = k + 2
        # and those of frames closed before the ERR came back are cancelled
        later = sum(1 for fr in frames[k + 1:]
                    if fr.end <= frames[k].end + margin_bits(cap, frame_at(cap, fr.end)))
        plan['queued'] = (k + 1, k + 1 + later)
        # the DMA may run through the rest of the ring before the ERR comes back
        last = frames[-1].end
        plan['park'] = int(last <= frames[k].end + margin_bits(cap, frame_at(cap, last))
                           and not rx['spare'])
    else:
        raise CaseError('unknown bus error kind %s' % b['kind'])
    plan['lost'] = [frame_time(cap, fr.end) for fr in frames[first_lost:]]
    plan['t'] = frame_time(cap, frames[k].end)
    return plan


def fenced_holes(sc, d, c, link, queued, written, t):
    """FRAME_DONEs fenced on status writes or write-backs that failed or were cancelled are
    holes (architecture.rst, DMA engine, Answers): of the queued writes (fewest, most) those
    not written. written: the fewest and most written; link: what shows the count written.
    t: time of the first such FRAME_DONE, for the ideal device."""
    if queued[1] > written[0]:
        sc.ev_fence.append({'dir': d, 'chan': c, 'link': link, 'queued': list(queued),
                            'written': list(written), 't': t})


def add_bound(sc, key, lo, hi, link=None):
    """Events of one (type, dir, chan): of the first hi expected, those past lo may be
    missing, as a suffix of the hi; link caps hi at what the ring or write-backs show."""
    sc.ev_bounds.append([key[0], key[1], key[2], lo, hi, link])


def rx_stops_on_pool(sc, c, frames, pool, refill_idx):
    """Completion of the stops of a channel with withheld descriptors: a stop
    waits for the refill's kick when frames wait in the pool (the kick is never
    held behind it, architecture.rst, Commands). A command written while such a stop still runs is
    not modelled."""
    o = sc.chans[c]
    cap = sc.rx_cap[c]
    cmds = sorted(sc_rx_cmds(sc, c), key=lambda x: x[0])
    for j, (f, op, cmd) in enumerate(cmds):
        if op != 'stop' or cmd.get('rx_done') is None:
            continue
        end = rx_stop_drained(frames, pool, o, refill_idx, cmd['rx_done'])
        if end is None:
            raise CaseError('rx stop on channel %d waits for descriptors that never come' % c)
        if end == cmd['rx_done']:
            continue
        if any(cap[f2] <= end + margin_bits(cap, frame_at(cap, end), 1) for f2, _, _ in cmds[j + 1:]):
            raise CaseError('rx command on channel %d while a stop waits for descriptors: '
                            'not modelled' % c)
        cmd['rx_done'] = end
        cmd['done_f'] = frame_time(cap, end)


def rx_expect(sc, decoded, alt=None, cuts=None, unsure=None):
    """Expected rings (per channel, per epoch) and receive events. A frame in
    unsure (decode_rx) has its FRAME_DONE, and the ring-empty park at its
    end, as optional events."""
    rings = {}
    events = []
    for c, tagged in sorted(decoded.items()):
        o = sc.chans[c]
        rx = o['rx']
        cap = sc.rx_cap.get(c, [0] * (sc.nframes + 1))
        alt_tagged = alt.get(c) if alt else None
        if alt_tagged is not None and len(alt_tagged) != len(tagged):
            raise CaseError('channel %d: timing variants decode to different frame counts' % c)
        pooled = rx['desc_limit'] is not None
        refill_idx = [cap[r['frame']] for r in sc.refills if r['chan'] == c]
        if pooled:
            if any(e for e, _ in tagged):
                raise CaseError('pool model and resets on one channel')
            if any(op == 'kick' for _, op, _ in sc_rx_cmds(sc, c)):
                raise CaseError('kick commands on channel %d besides its refills' % c)
            pool, parks = pool_model([fr for _, fr in tagged], o, sc, refill_idx)
            rx_stops_on_pool(sc, c, [fr for _, fr in tagged], pool, refill_idx)
        else:
            pool, parks = [(None, False)] * len(tagged), None
        # buffer size and truncation
        lens = [hdlc.frame_fields(fr, rx['fcs'], rx['max_len'])['stored'] for _, fr in tagged]
        buf = rx['buf'] if rx['buf'] is not None else max([4] + [(n + 3) & ~3 for n in lens])
        buf = min(buf & ~3, 16380)
        rx['buf_size'] = buf
        err = [b for b in sc.bus_errors if b['dir'] == 'rx' and b['chan'] == c]
        stop_at = None
        if err:
            if pooled or len(err) > 1:
                raise CaseError('rx channel %d: one bus error, no pool model' % c)
            b = err[0]
            e0 = [fr for e, fr in tagged if e == 0]
            plan = rx_error_plan(sc, c, b, e0, buf)
            stop_at = plan['hi']
            if b['rule']:
                sc.rx_ring_need[c] = len(e0)   # the ring gives every frame its descriptor
            events.append((EV_BUS_ERR, 0, c, BUS_ERR_INFO[b['kind']], plan['t']))
            events.extend((EV_LOST, 0, c, 0, t) for t in plan['lost'])
            add_bound(sc, (EV_LOST, 0, c), 0, len(plan['lost']))
            if plan['park']:
                events.append((EV_RING_EMPTY, 0, c, 0, plan['t'] + 0.01))
            add_bound(sc, (EV_RING_EMPTY, 0, c), 0, plan['park'])
        epochs = {}
        ordinal = 0
        for i, (epoch, fr) in enumerate(tagged):
            p = pool[i]
            t = frame_time(cap, fr.end)
            if p is None:
                events.append((EV_LOST, 0, c, 0, t))
                continue
            f = hdlc.frame_fields(fr, rx['fcs'], rx['max_len'])
            stored, ovr = p
            if stored is None:
                stored = f['stored']
            entry = {'octets': fr.octets[:stored], 'f': f, 'ovr': ovr, 't': t,
                     'loose': None, 'end': fr.end}
            if alt_tagged is not None:
                fa = alt_tagged[i][1]
                if fa.kind != fr.kind:
                    raise CaseError('channel %d: timing variants differ in kind' % c)
                if fa.octets != fr.octets or fa.tail_n != fr.tail_n:
                    if fr.kind == 'close':
                        raise CaseError('channel %d: a closed frame depends on timing' % c)
                    fa_f = hdlc.frame_fields(fa, rx['fcs'], rx['max_len'])
                    lo = min(f['stored'], fa_f['stored'])
                    if fa_f['stored'] > f['stored']:
                        entry['octets'] = fa.octets[:fa_f['stored']]
                        entry['f'] = fa_f
                    entry['loose'] = lo
            if stop_at is not None and epoch == 0 and ordinal >= stop_at:
                ordinal += 1
                continue
            ordinal += 1
            epochs.setdefault(epoch, []).append(entry)
        n_epochs = 1 + max([e for e, _ in tagged] + [0])
        if rx['desc_limit'] is None and any(r['chan'] == c for r in sc.refills):
            raise CaseError('refill on channel %d without desc_limit' % c)
        if parks is None:
            parks = rx_epoch_parks(sc, c, epochs, n_epochs, err, (cuts or {}).get(c, ()))
        unsure_c = (unsure or {}).get(c, [])
        if unsure_c and not sc.optional_events:
            raise CaseError('rx channel %d: abort and reset back to back in a frame need '
                            'optional_events' % c)
        for pos in parks:
            events.append((EV_RING_EMPTY, 0, c, (0, None) if pos in unsure_c else 0,
                           frame_time(cap, pos) + 0.01))
        if err:
            last = n_epochs == 1                # the erring ring is the one dumped
            if last:
                sc.rx_bounds[c] = (plan['lo'], plan['hi'])
            if rx['frame_ev']:
                add_bound(sc, (EV_FRAME_DONE, 0, c), plan['fd_lo'], plan['hi'],
                          'rx' if last else None)
                fenced_holes(sc, 0, c, 'rx' if last else None, plan['queued'],
                             (plan['lo'], plan['hi']), plan['t'])
        lap = rx_lap(sc, c, epochs, n_epochs)
        rings[c] = []
        for e in range(n_epochs):
            ents = []
            for idx, en in enumerate(epochs.get(e, [])):
                if lap:
                    idx %= lap
                f = en['f']
                length = len(en['octets'])
                lv = f['len_viol']
                if length > buf:
                    length = buf
                    lv = True
                word = hdlc.status_word(length, f['fcs_err'], f['abort'], f['non_octet'],
                                        lv, en['ovr'])
                loose = en['loose']
                if loose is not None:
                    loose = min(loose, length)
                ents.append({'index': idx, 'status': word, 'data': en['octets'][:length],
                             'loose': loose, 'end': en['end']})
                if rx['frame_ev']:
                    info = ring_index(sc, idx) | ((word >> 30) & 1) << 15
                    events.append((EV_FRAME_DONE, 0, c,
                                   (info, None) if en['end'] in unsure_c else info, en['t']))
            rings[c].append(ents)
    return rings, events


def rx_lap(sc, c, epochs, n_epochs):
    """Descriptors of a receive ring that software gives again (rx rearm): half the frames,
    each descriptor returned twice; None without rearm."""
    if not sc.chans[c]['rx'].get('rearm'):
        return None
    n = len(epochs.get(0, []))
    lap = n // 2
    if n_epochs > 1 or n != 2 * lap or lap < 2 or lap & (lap - 1) or \
            sc.chans[c]['rx']['desc_limit'] is not None or sc_rx_cmds(sc, c) or \
            any(b['dir'] == 'rx' and b['chan'] == c for b in sc.bus_errors):
        raise CaseError('rx channel %d: re-armed descriptors need 2 * 2^k frames, no commands, '
                        'resets, bus errors or withheld descriptors' % c)
    sc.rx_lap[c] = lap
    return lap


# --- transmit ------------------------------------------------------------------------

class TxTimeline:
    """Frame-level model of one transmit channel: frames leave back to back
    while started; commands split the sequence. Positions are channel bits."""

    def __init__(self, sc, o):
        self.sc = sc
        self.o = o
        self.tx = o['tx']
        self.cap = sc.tx_cap[o['chan']]
        self.mf = max(1, self.tx['min_flags'])
        self.region_bytes = 16 * self.tx['units']
        # re-armed descriptors (tx rearm) carry the frames after the first lap
        self.lap = len(self.tx['frames']) if self.tx.get('rearm_frames') else None
        self.ring = list(self.tx['frames']) + list(self.tx.get('rearm_frames', []))
        self.epoch = 0
        self.queue = list(range(len(self.ring)))
        self.sched = []
        self.running = False
        self.out = []            # items: dict kind, payload, index, epoch, s, e, wb
        self.dry = []            # ring-empty parks: channel bit positions
        self.free = 0
        self.underrun = {}       # ring index (epoch 0) -> octets sent before the abort
        self.stop_frame = None   # (out index, item) of the frame a running stop waits for
        self.stop_cmd = None     # that stop
        self.held = None         # the command held behind it
        self.group_t = None
        self.group = []          # commands written back to back at group_t
        self.start_kick = None   # frame of the kick of a start held behind a stop
        self.late_kicks = []     # starts whose kick follows their CMD_DONE, if the ring fits

    def nbits(self, payload):
        return tx_bits(payload, self.tx['fcs'])

    def start(self, t):
        if self.running:
            return
        self.running = True
        f = frame_at(self.cap, t)
        delta = 8 * self.mf + (self.cap[min(f + 1, len(self.cap) - 1)] - self.cap[f]) // 4
        s = max(t, self.free) + delta
        self.sched = []
        for i in self.queue:
            p = self.ring[i]
            e = s + self.nbits(p) + 8
            self.sched.append((i, s, e))
            s = e + 8 * (self.mf - 1)
        self.queue = []

    def _unread_words(self, t, stuffing=1.0):
        """Pool words the DMA has still to read at t: an upper bound, or with
        stuffing = 1.2 (at most one zero per five bits) a lower bound."""
        words = 0
        for i, s, e in self.sched:
            n = len(self.ring[i])
            if t >= s:
                # data bits left on the line, less the FCS and the closing flag
                bits = max(0, (e - t) - self.tx['fcs'] - 8)
                n = min(n, int(bits / 8 / stuffing) + (stuffing == 1.0))
            else:
                words += 1                   # its header word
            words += (n + 3) // 4 if stuffing == 1.0 else n // 4
        return words

    def dma_parked(self, t):
        """Has the DMA read every frame and parked on the next descriptor
        (not owned)? The engine asks for data while THRESH words are free, so
        the DMA keeps the pool within THRESH words of full; one word may stay
        free and one more covers the timeline estimate. Raises where the
        timing leaves it open."""
        if self.queue or not self.running:
            return False
        if not self.sched:
            return True
        region = self.region_bytes // 4
        thresh = self.tx['thresh'] or min(16, self.tx['units'])
        if self._unread_words(t) + thresh + 2 <= region:
            return True
        if self._unread_words(t, 1.2) > region:
            return False
        raise CaseError('tx channel %d: command when the DMA may or may not have read '
                        'the last frame' % self.o['chan'])

    def ring_fits_pool(self):
        """Could the DMA read every queued frame into the pool at once (header word
        and data words of each)? Then a start that pushes a service may let it find
        the ring empty and park before a kick that follows the start's CMD_DONE;
        that kick parks again and posts RING_EMPTY once more (the documents leave
        open whether a start pushes a service: the event is optional)."""
        words = sum((len(self.ring[i]) + 3) // 4 + 1 for i in self.queue)
        return words <= self.region_bytes // 4

    def kick(self, t):
        """A kick unparks a channel parked for an empty ring; the head is
        still not owned, so it parks again and posts RING_EMPTY again."""
        self._commit(t)
        if not self.running:
            raise CaseError('tx kick on stopped channel %d: not modelled' % self.o['chan'])
        if self.dma_parked(t):
            self.dry.append(t)

    def _commit(self, t):
        while self.sched and self.sched[0][2] <= t:
            i, s, e = self.sched.pop(0)
            self._sent(i, s, e)

    def _sent(self, i, s, e):
        index = i % self.lap if self.lap else i
        if self.epoch == 0 and i in self.underrun:
            # underrun: the abort on the line after the octets present; the frame
            # counts as sent and its descriptor is written back
            self.out.append({'kind': 'abort', 'payload': self.ring[i], 'index': index,
                             'epoch': self.epoch, 's': s, 'e': e, 'wb': True,
                             'prefix': self.underrun[i]})
        else:
            self.out.append({'kind': 'frame', 'payload': self.ring[i], 'index': index,
                             'epoch': self.epoch, 's': s, 'e': e, 'wb': True})
        self.free = e

    def returned(self):
        """Descriptors of the current ring epoch written back so far (the tail)."""
        return sum(1 for it in self.out if it['epoch'] == self.epoch and it['wb'])

    def in_flight(self, t):
        if self.sched and self.sched[0][1] <= t < self.sched[0][2]:
            return self.sched[0]
        return None

    def locate(self, k, at=0.5):
        """Line frame at fraction at (default the middle) of the k-th item sent
        (counting all sent)."""
        n = len(self.out)
        j = k - n
        if not self.running or j < 0 or j >= len(self.sched):
            raise CaseError('tx channel %d: item %d not scheduled' % (self.o['chan'], k))
        i, s, e = self.sched[j]
        f = frame_at(self.cap, s + int(at * (e - s)))
        m = margin_bits(self.cap, f)
        if s + m > self.cap[f] or self.cap[f + 1] + m > e:
            raise CaseError('tx channel %d: frame %d too short for the margin'
                            % (self.o['chan'], k))
        return f

    def _check_margin(self, t, need_unread):
        """A command must not land near a frame boundary; need_unread: the DMA
        must still be reading the frame in flight."""
        f = frame_at(self.cap, t)
        m = margin_bits(self.cap, f)
        for i, s, e in self.sched:
            if abs(s - t) < m or abs(e - t) < m:
                raise CaseError('tx channel %d: command near a frame boundary' % self.o['chan'])
        cur = self.in_flight(t)
        if cur and need_unread:
            rest = (cur[2] - t) / 8.0 / 1.25
            if rest < self.region_bytes + m / 8:
                raise CaseError('tx channel %d: frame in flight too short behind the pool'
                                % self.o['chan'])
        return cur

    def pending_until(self, t):
        """End of the frame a running stop still waits for at t, or None."""
        if self.stop_frame is not None and t < self.stop_frame[1]['e']:
            return self.stop_frame[1]['e']
        return None

    def abort_stop(self, t):
        """An abort while a stop waits for its frame (architecture.rst, Commands): the stop ends and
        the frame is aborted on the line now; it counts as sent and is written
        back; the descriptors after it stay owned (head rewound to the tail)."""
        k, it = self.stop_frame
        m = margin_bits(self.cap, frame_at(self.cap, t))
        if t - it['s'] < m or it['e'] - t < m:
            raise CaseError('tx channel %d: abort near a frame boundary' % self.o['chan'])
        self.out[k] = dict(it, kind='abort', e=t, wb=True)
        self.stop_frame = None
        self.free = t

    def command(self, cmd, t):
        """One command as the executor runs it (architecture.rst, Commands): a stop runs until
        the frame it waits for has been sent; the command behind it is held and
        applied at that end, one more is refused (RESULT 2); an abort or a
        reset ends the stop and the held command (RESULT 1) and runs at once.
        Other commands complete at once here, but may still run when the next
        one of the same program group arrives. A kick is never held."""
        op = cmd['op']
        if self.lap:
            raise CaseError('tx %s on channel %d with re-armed descriptors: not modelled'
                            % (op, self.o['chan']))
        self.flush(t)
        if self.start_kick is not None:
            raise CaseError('tx %s on channel %d after a start held behind a stop: not '
                            'modelled' % (op, self.o['chan']))
        done = t
        if op == 'kick':
            set_result(cmd, 0)
            self.kick(t)
            cmd['done_f'] = frame_time(self.cap, t)
            return
        if t != self.group_t:
            self.group_t, self.group = t, []
        prior = self.group
        self.group = prior + [cmd]
        wait = self.pending_until(t)
        if wait is not None:
            # written in a later group than the stop, its time is less sure
            if not any(x is self.stop_cmd for x in prior) and \
                    wait - t < margin_bits(self.cap, frame_at(self.cap, t), 1):
                raise CaseError('tx %s on channel %d near the end of the frame a stop waits '
                                'for' % (op, self.o['chan']))
            if op in ('reset', 'abort'):
                set_result(self.stop_cmd, 1)
                if self.held is not None:
                    set_result(self.held, 1)
                    self.held = None
                self.stop_cmd = None
                set_result(cmd, 0)
                if op == 'reset':
                    self.reset(t, cmd.get('frames_bytes', []))
                else:
                    self.abort_stop(t)
                    cmd['tail_after'] = self.returned()
            elif self.held is None:
                self.held = cmd
                cmd['held'] = True
                set_result(cmd, 0)
                done = wait
            else:
                set_result(cmd, 2)             # refused at once
            cmd['done_f'] = frame_time(self.cap, done)
            return
        if len(prior) >= 2 and op != 'reset':
            raise CaseError('tx: three commands back to back on channel %d; the third may be '
                            'held or refused' % self.o['chan'])
        if op == 'reset':
            for x in prior:
                set_result(x, (0, 1))
        elif op == 'abort' and prior and prior[-1]['op'] == 'stop':
            set_result(prior[-1], (0, 1))
        set_result(cmd, 0)
        # written behind another command of its group, a start may be held: its
        # kick waits for the start's CMD_DONE (a kick is never held)
        cmd['kick_wait'] = bool(prior)
        if op == 'start' and prior and cmd.get('kick', True) and not self.running and \
                self.ring_fits_pool():
            self.late_kicks.append(t)
        done = self._apply(cmd, t)
        if done > t:
            self.stop_cmd = cmd
        cmd['done_f'] = frame_time(self.cap, done)

    def _apply(self, cmd, t):
        op = cmd['op']
        if op == 'start':
            if self.running:
                # the DMA unparks as for a kick (architecture.rst, Commands): a ring read
                # whole parks again and posts RING_EMPTY
                self.kick(t)
                return t
            if not self.queue:
                raise CaseError('tx start on channel %d with nothing to send: the start '
                                'and its kick park on the empty ring; not modelled'
                                % self.o['chan'])
            self.start(t)
        elif op == 'stop':
            return self.stop(t)
        elif op == 'abort':
            self.abort(t)
            cmd['tail_after'] = self.returned()
        elif op == 'reset':
            self.reset(t, cmd.get('frames_bytes', []))
        else:
            raise CaseError('unknown command %s' % op)
        return t

    def flush(self, t):
        """At the end of the frame a stop waits for (t None: the end of the
        run), the stop completes and the held command is applied. A held start
        sends from its kick, two line frames after the end (the program kicks
        once the start is done); the frames themselves are the same."""
        if self.stop_cmd is None:
            return
        end = self.stop_frame[1]['e']
        if t is not None and t < end:
            return
        if t is not None and t - end < margin_bits(self.cap, frame_at(self.cap, end), 1) // 4:
            raise CaseError('tx command on channel %d right after a stop completed: held or '
                            'not is open' % self.o['chan'])
        self.stop_cmd = None
        cmd, self.held = self.held, None
        if cmd is None:
            return
        if cmd['op'] == 'start':
            if cmd.get('kick', True) and self.ring_fits_pool():
                self.late_kicks.append(end)
            kf = int(frame_time(self.cap, end)) + 2
            if kf + 1 >= len(self.cap):
                raise CaseError('tx start on channel %d held past the end' % self.o['chan'])
            cmd['kick_frame'] = kf
            self._apply(cmd, self.cap[kf])
            self.start_kick = kf
        else:
            self._apply(cmd, end)

    def stop(self, t):
        """Returns the channel bit position where the stop completes."""
        self._commit(t)
        if not self.running:
            return t                # architecture.rst, Commands: on a stopped channel done at once
        cur = self._check_margin(t, True)
        if cur:
            self.sched.pop(0)
            self._sent(*cur)
            self.stop_frame = (len(self.out) - 1, self.out[-1])
        self.queue = [i for i, _, _ in self.sched]
        self.sched = []
        self.running = False
        if not self.queue and cur is None:
            self.dry.append(self.free)
        self.free = max(self.free, t)
        return cur[2] if cur else t

    def abort(self, t):
        self._commit(t)
        if self.pending_until(t) is not None:
            # architecture.rst, Commands: the abort ends the stop it finds running and aborts the frame that
            # stop waited for (written back, as an aborted frame)
            k, it = self.stop_frame
            m = margin_bits(self.cap, frame_at(self.cap, t))
            if t - it['s'] < m or it['e'] - t < m:
                raise CaseError('tx channel %d: abort near a frame boundary' % self.o['chan'])
            self.out[k] = dict(it, kind='abort', e=t, wb=True)
            self.stop_frame = None
            self.free = t
            return
        if not self.running:
            return                  # after a stop, abort or reset: nothing in flight
        cur = self._check_margin(t, False)
        if self.sched and self.dma_parked(t):
            # the DMA read every frame into the pool, found the next descriptor not owned and
            # parked (RING_EMPTY), before the abort dropped the frames behind the current one
            self.dry.append(self.sched[0][1])
        if cur:
            self.sched.pop(0)
            self.out.append({'kind': 'abort', 'payload': self.ring[cur[0]], 'index': cur[0],
                             'epoch': self.epoch, 's': cur[1], 'e': t, 'wb': True})
        elif not self.sched and self.running:
            self.dry.append(self.free)
        self.queue = [i for i, _, _ in self.sched]
        self.sched = []
        self.running = False
        self.free = max(self.free, t)

    def reset(self, t, frames):
        self._commit(t)
        if self.pending_until(t) is not None:
            # architecture.rst, Commands: the reset ends the pending stop; its frame is cut on the line
            k, it = self.stop_frame
            m = margin_bits(self.cap, frame_at(self.cap, t))
            if t - it['s'] < m or it['e'] - t < m:
                raise CaseError('tx channel %d: reset near a frame boundary' % self.o['chan'])
            if self.tx['idle'] != 'ones':
                raise CaseError('tx reset in a frame needs all-ones idle to show as an abort')
            self.out[k] = dict(it, kind='abort', e=t, wb=False)
            self.free = t
        self.stop_frame = None
        last = self.out[-1] if self.out else None
        if last and last['kind'] == 'abort' and last['wb'] and last['e'] == t:
            # written right behind an abort: its write-back may be dropped (architecture.rst, Commands)
            if not self.sc.optional_events:
                raise CaseError('tx channel %d: abort and reset back to back need '
                                'optional_events' % self.o['chan'])
            last['wb_maybe'] = True
        cur = self._check_margin(t, False)
        if cur:
            if self.tx['idle'] != 'ones':
                raise CaseError('tx reset in a frame needs all-ones idle to show as an abort')
            self.sched.pop(0)
            unread = (cur[2] - t) / 8.0 / 1.25 - self.region_bytes
            if not self.sched and unread < margin_bits(self.cap, frame_at(self.cap, t)) / 8:
                raise CaseError('tx channel %d: last frame too short behind the pool at reset'
                                % self.o['chan'])
            self.out.append({'kind': 'abort', 'payload': self.ring[cur[0]], 'index': cur[0],
                             'epoch': self.epoch, 's': cur[1], 'e': t, 'wb': False})
        elif self.running and not self.sched and self.ring:
            self.dry.append(self.free)
        self._new_ring(t, frames)

    def _new_ring(self, t, frames):
        """After a reset: stopped, a new ring epoch with these frames queued."""
        self.running = False
        self.sched = []
        self.epoch += 1
        self.ring = list(frames)
        self.queue = list(range(len(self.ring)))
        self.free = max(self.free, t)

    def hw_reset(self, t, frames):
        """rst_ni pulsed at t: like a channel reset, but the frame in flight is
        cut wherever it is (the checker takes the frames before a reset as a
        prefix, so its outcome is left open)."""
        self._commit(t)
        if self.pending_until(t) is not None:
            raise CaseError('tx channel %d: a stop pending at the hardware reset: not modelled'
                            % self.o['chan'])
        cur = self.in_flight(t)
        if cur:
            self.sched.pop(0)
            self.out.append({'kind': 'abort', 'payload': self.ring[cur[0]], 'index': cur[0],
                             'epoch': self.epoch, 's': cur[1], 'e': t, 'wb': False,
                             'cut': True})
        self._new_ring(t, frames)

    def line_down(self, t_down, t_up, frames=2, why='clock stop'):
        """The highway's bit clock stops at t_down and the highway is aligned
        again from t_up. Once CLK_LOSS is raised the down-lane stream brings
        requests without line_ok during the stop (architecture, Down-lane
        stream), so the frame in flight ends like an underrun there: abort,
        UNDERRUN with its sent number, the frame counts as sent and is written
        back. The frames behind it start once line_ok is back. Returns the
        UNDERRUN event or None. frames: the margin to a frame boundary; why:
        what takes the line down (CTRL.ENABLE = 0 does the same)."""
        self._commit(t_down)
        m = margin_bits(self.cap, frame_at(self.cap, t_down), frames)
        for i, s, e in self.sched:
            if abs(s - t_down) < m or abs(e - t_down) < m:
                raise CaseError('tx channel %d: %s near the start or end of frame %d'
                                % (self.o['chan'], why, i))
        cur = self.in_flight(t_down)
        ev = None
        if cur:
            self.sched.pop(0)
            sent = sum(1 for it in self.out if it['epoch'] == self.epoch)
            self.out.append({'kind': 'abort', 'payload': self.ring[cur[0]], 'index': cur[0],
                             'epoch': self.epoch, 's': cur[1], 'e': t_down, 'wb': True})
            ev = (EV_UNDERRUN, 1, self.o['chan'], sent & 0xFF, frame_time(self.cap, t_down))
        if self.running:
            self.queue = [i for i, _, _ in self.sched] + self.queue
            self.sched = []
            self.running = False
            self.free = max(self.free, t_up)
            self.start(t_up)
        return ev

    def finish(self, t_end):
        for i, s, e in self.sched:
            if e >= t_end:
                raise CaseError('tx channel %d: frames do not fit before the end'
                                % self.o['chan'])
        last = self.sched[-1][1] if self.sched else self.free
        self._commit(t_end)
        if self.running and self.ring:
            self.dry.append(last)


def tx_expect(sc):
    """Expected transmit items per channel, transmit events, command frames."""
    timelines = {}
    events = []
    for c, o in sorted(sc.chans.items()):
        if o['tx'] is None or c not in sc.tx_cap or not o['tx']['frames'] and not any(
                cmd['chan'] == c and cmd.get('dir') == 'tx' for cmd in sc.cmds):
            continue
        tl = TxTimeline(sc, o)
        sf = o['tx']['start_frame']
        tl.setup_start = sf is None
        if tl.setup_start and tl.ring_fits_pool():
            tl.late_kicks.append(tl.cap[min(sc.lead, 4)])    # the setup kicks after V
        tl.start(tl.cap[sf if sf is not None else min(sc.lead, 4)])
        timelines[c] = tl
    events.extend(tx_underruns(sc, timelines))
    case_stops = list(sc.clk_stops)     # the framer's; line-downs add their own
    import linedown     # it builds on this module, so it is loaded here
    events.extend(linedown.apply(sc, timelines))
    import txabort
    txabort.apply(sc, timelines)
    events.extend(tx_clk_stops(sc, timelines, case_stops))
    import enable
    events.extend(enable.tx_apply(sc, timelines))
    stops = {}      # per channel its latest stop
    held = {}       # per channel the latest time a command was held behind a stop to
    for cmd in sc.cmds:
        if cmd.get('dir') != 'tx':
            continue
        c = cmd['chan']
        tl = timelines.get(c)
        if tl is None:
            raise CaseError('tx command on channel %d without transmit' % c)
        if cmd.get('hw'):
            cmd['frame'] = cmd['at_frame']
            if cmd['op'] == 'reset':
                tl.hw_reset(tl.cap[cmd['frame']], cmd['frames_bytes'])
            else:
                tl.start(tl.cap[cmd['frame']])
            continue
        if 'on' in cmd:
            raise CaseError('tx command on another highway\'s pulse: not modelled (line_downs)')
        if tl.setup_start and cmd['op'] in ('stop', 'abort', 'reset'):
            raise CaseError('tx %s on channel %d needs tx.start_frame' % (cmd['op'], c))
        if 'at_frame' in cmd:
            f = cmd['at_frame']
        elif 'during' in cmd:
            f = tl.locate(cmd['during'], cmd.get('at', 0.5))
        elif 'after_prev' in cmd:
            f = after_prev(sc, cmd)
        else:
            raise CaseError('tx command needs at_frame, during or after_prev')
        cmd['frame'] = f
        tl.command(cmd, tl.cap[f])
    for c, tl in timelines.items():
        tl.flush(None)
        tl.finish(tl.cap[sc.nframes - 2])
        errs = [b for b in sc.bus_errors if b['dir'] == 'tx' and b['chan'] == c]
        if errs:
            if len(errs) > 1 or tl.lap or any(cmd['chan'] == c and cmd.get('dir') == 'tx'
                                              for cmd in sc.cmds):
                raise CaseError('tx channel %d: one bus error, no commands' % c)
            t = tx_error_plan(sc, tl, errs[0])
            events.append((EV_BUS_ERR, 1, c, BUS_ERR_INFO[errs[0]['kind']], t))
        for it in tl.out:
            if it['wb'] and tl.tx['frame_ev']:
                idx = ring_index(sc, it['index'])
                events.append((EV_FRAME_DONE, 1, c, (idx, None) if it.get('wb_maybe') else idx,
                               frame_time(tl.cap, it['e'])))
        for pos in tl.dry:
            events.append((EV_RING_EMPTY, 1, c, 0, frame_time(tl.cap, pos)))
        for pos in tl.late_kicks:
            events.append((EV_RING_EMPTY, 1, c, (0, None), frame_time(tl.cap, pos) + 0.02))
    linedown.check_others(sc, timelines)
    return timelines, events


def tx_error_plan(sc, tl, b):
    """Transmit channel with the error b: frames on the line (those wholly read before the
    error, every earlier one at least; a frame partly in the pool starts only with half the
    region there, architecture Between frames, and then ends in an underrun abort),
    write-backs and FRAME_DONEs. Trims tl.out to the most frames possible, each written back
    up to the most write-backs possible, and returns the error's line frame."""
    c = tl.o['chan']
    items = [it for it in tl.out if it['kind'] == 'frame']
    n = len(items)
    region = tl.region_bytes // 4
    half = region // 2
    words = [1 + (len(it['payload']) + 3) // 4 for it in items]   # header and data words
    k = err_point(b, n)

    def margin(t):
        return margin_bits(tl.cap, frame_at(tl.cap, t))

    def read_time(pos):
        # the DMA reads stream word pos only into free pool space: once the engine has
        # taken word pos - region, at the earliest when that word's frame starts
        x, acc = pos - region, 0
        for i, wd in enumerate(words):
            if x < acc + wd:
                return items[i]['s'] - margin(items[i]['s']) if x >= 0 else 0
            acc += wd
        return items[-1]['e']

    def sent_before(t):
        return sum(1 for it in items if it['e'] + margin(it['e']) <= t)

    bound = {'abort_at': [], 'abort_need': []}
    fd_lo = None
    park = 0
    if b['kind'] == 'data':
        # a random word stays where the abort is not certain (the ideal device sends none)
        w = err_word(sc, b, (len(items[k]['payload']) + 3) // 4, half + 16)
        bound['lo'] = bound['hi'] = k
        wb_lo, wb_hi = min(k, sent_before(read_time(sum(words[:k]) + 1 + w))), k
        # frame k's header and words before w may reach half the region; those before the
        # failing burst (16 words at most) are in the pool for sure
        if 1 + w >= half - 1:
            bound['abort_at'] = [k]
        if max(0, w - 15) + 1 >= half + 2:
            bound['abort_need'] = [k]
    elif b['kind'] == 'desc':
        # descriptor k is read once k - 1 is current: frame k - 2 wholly read
        bound['lo'], bound['hi'] = max(0, k - 1), k
        wb_lo = min(k - 1, sent_before(read_time(sum(words[:k - 1])))) if k >= 1 else 0
        wb_hi = k
        if k >= 1 and words[k - 1] >= half - 1:
            bound['abort_at'] = [k - 1]
    elif b['kind'] == 'status':
        # write-backs go out in ring order, each after its frame was sent
        bound['lo'], bound['hi'] = k + 1, n
        wb_lo = wb_hi = k
        fd_lo = min(k, sent_before(items[k]['e']))
        bound['abort_at'] = [m for m in range(k + 1, n) if words[m] >= half - 1]
        park = int(sum(words[k + 1:]) <= region + 16)
    else:
        raise CaseError('unknown bus error kind %s' % b['kind'])
    if bound['abort_need'] and k >= n:
        raise CaseError('tx channel %d: abort required after the last frame' % c)
    tl.out = items[:bound['hi']]
    for i, it in enumerate(tl.out):
        it['wb'] = i < wb_hi
    tl.dry = tl.dry[-1:] if park else []
    sc.tx_bounds[c] = bound
    sc.tx_wb_bounds[c] = (wb_lo, wb_hi)
    if tl.tx['frame_ev']:
        add_bound(sc, (EV_FRAME_DONE, 1, c), wb_lo if fd_lo is None else fd_lo, wb_hi, 'wb')
        # A transmit FRAME_DONE is posted once its write-back is acknowledged
        # (architecture.rst, DMA engine, Answers): a failed write-back posts BUS_ERR and
        # no FRAME_DONE, so it leaves no hole.
    add_bound(sc, (EV_RING_EMPTY, 1, c), 0, len(tl.dry))
    add_bound(sc, (EV_UNDERRUN, 1, c), 0, 0, 'abort')
    return frame_time(tl.cap, items[k]['s'])


def restart_gap(sc, intents):
    """A hardware reset's restart is timed by the program: no receive frame may
    start between the frame before the reset and the frame after the restart
    frame, or end in the frames around the restart frame."""
    for c, its in sorted(intents.items()):
        cap = sc.rx_cap[c]
        h = sc.rx_hwy[c]
        r, s = sc.rst_frame[h], sc.restart_frame[h]
        for it in its:
            fs, fe = frame_at(cap, it['start']), frame_at(cap, it['end'])
            if r - 1 <= fs <= s + 1 or s - 2 <= fe <= s + 1:
                raise CaseError('rx channel %d: a frame in frames %d..%d, between the reset '
                                'and the restart' % (c, fs, fe))


def tx_clk_stops(sc, timelines, stops):
    """Transmit channels on a highway whose bit clock stops before frame f
    (framer clk_stops; architecture, Clocks, resets and crossings, and Highway
    interface): the line is down from f; the down-lane stream ends the frame in
    flight during the stop, and with force-hunt from CLK_LOSS the highway hunts
    on its return and is aligned from frame f + 2 (pulse at f + 1, good frame).
    A stop across a hardware reset is left to the reset."""
    import linedown
    events = []
    if sc.hw_reset:
        return events
    for st in sorted(stops, key=lambda x: x['frame']):
        if any(sc.tx_hwy.get(ld['chan']) == st['hwy'] for ld in sc.line_downs):
            raise CaseError('clock stop on highway %d and a line-down there: not modelled'
                            % st['hwy'])
        for c, tl in sorted(timelines.items()):
            if sc.tx_hwy.get(c) != st['hwy']:
                continue
            linedown.alone(sc, c)
            f = st['frame']
            ev = tl.line_down(tl.cap[f], tl.cap[min(f + 2, sc.nframes)])
            if ev:
                events.append(ev)
    return events


def hold_window(sc, u, tx_plan):
    """(lo, hi, cycles) of the held read for an underrun entry: word u['word']
    of frame u['frame']'s buffer; 80 core cycles per microsecond."""
    addr, _ = tx_plan[u['chan']]['bufs'][0][u['frame']]
    lo = addr + 4 * u['word']
    return lo, lo + 4, int(round(u['us'] * 80))


def tx_underruns(sc, timelines):
    """Transmit underruns forced by a held host read (case key ``underruns``:
    chan, frame k, word w of frame k's buffer, us). The read of word w is
    answered ``us`` late, and Wishbone answers in order, so the whole bus waits.

    Per architecture.rst (transmit engine and DMA plan): the DMA reads a word
    only into free pool space, so with w >= the region's words W the engine
    has consumed frame k's first words when word w is read: frame k is in DATA.
    It consumes the at most W words in the pool and then misses octet 4w: the
    abort on the line, UNDERRUN with INFO = the frame's sent number (frames
    sent before it since the reset), SKIP; the frame counts as sent and its
    descriptor is written back (OWN = 0). Later frames go out intact.

    Raises CaseError where the outcome depends on timing: a hold too short to
    drain the pool, other transmit channels whose frames could start before
    they are whole in the pool (they would underrun too), receive pools that
    could fill during the hold."""
    events = []
    seen = set()
    for u in sc.underruns:
        c, k, w, us = u['chan'], u['frame'], u['word'], u['us']
        tl = timelines.get(c)
        if tl is None or c in seen:
            raise CaseError('underrun on channel %d: no transmit, or a second one' % c)
        seen.add(c)
        if any(cmd['chan'] == c and cmd.get('dir') == 'tx' for cmd in sc.cmds) or \
                any(b['chan'] == c and b['dir'] == 'tx' for b in sc.bus_errors):
            raise CaseError('underrun on channel %d with commands or bus errors: not modelled'
                            % c)
        if not 0 <= k < len(tl.ring) or not tl.sched:
            raise CaseError('underrun on channel %d: no frame %d' % (c, k))
        region = tl.region_bytes // 4
        n = len(tl.ring[k])
        if w < region:
            raise CaseError('underrun on channel %d: word %d inside the first %d words; frame '
                            '%d may not have started when the read is held' % (c, w, region, k))
        if 4 * w + 8 > n:
            raise CaseError('underrun on channel %d: word %d not inside frame %d (%d octets)'
                            % (c, w, k, n))
        j = [i for i, _, _ in tl.sched].index(k)
        _, s_k, e_k = tl.sched[j]
        f = frame_at(tl.cap, s_k)
        per_frame = tl.cap[f + 1] - tl.cap[f]           # channel bits per 125 us
        drain_us = 125.0 * (4 * region * 10) / per_frame  # stuffed worst case
        if us < 2 * drain_us + 20:
            raise CaseError('underrun on channel %d: a hold of %d us may not drain a pool of '
                            '%d words (%.0f us)' % (c, us, region, drain_us))
        # the abort, then SKIP until the rest of the frame has arrived after the hold
        tl.underrun[k] = 4 * w
        hold_bits = {}
        for c2, tl2 in timelines.items():
            f2 = min(f, len(tl2.cap) - 2)               # the same line frame
            hold_bits[c2] = int((tl2.cap[f2 + 1] - tl2.cap[f2]) * (us / 125.0 + 2)) + 1
        shift = hold_bits[c]
        tl.sched = tl.sched[:j + 1] + [(i, s + shift, e + shift) for i, s, e in tl.sched[j + 1:]]
        t_us = frame_time(tl.cap, s_k)
        for c2, tl2 in timelines.items():
            if c2 == c:
                continue
            half = 2 * tl2.tx['units']
            for p in tl2.ring:
                if (len(p) + 3) // 4 + 1 >= half:
                    raise CaseError('underrun on channel %d: channel %d has frames of %d '
                                    'octets, which may start before they are whole in a pool '
                                    'of %d words and underrun in the hold'
                                    % (c, c2, len(p), 2 * half))
            # its frames after the hold start may wait for the bus: later, not changed
            t2 = tl2.cap[min(int(t_us), len(tl2.cap) - 1)]
            tl2.sched = [(i, s, e) if s < t2 else (i, s + hold_bits[c2], e + hold_bits[c2])
                         for i, s, e in tl2.sched]
        for c2, o in sc.chans.items():
            if o['rx'] is None or c2 not in sc.rx_cap:
                continue
            cap = sc.rx_cap[c2]
            per = max(cap[i + 1] - cap[i] for i in range(len(cap) - 1))
            fill = per * (us / 125.0 + 2) / 8.0
            thresh = o['rx']['thresh'] or min(16, o['rx']['units'])
            if fill + 4 * thresh + 16 > 16 * o['rx']['units'] / 2:
                raise CaseError('underrun on channel %d: receive channel %d may fill its pool '
                                '(%d units) in the %d us hold' % (c, c2, o['rx']['units'], us))
        sent = j + len(tl.out)                       # frames sent before it since the reset
        events.append((EV_UNDERRUN, 1, c, sent & 0xFF,
                       frame_time(tl.cap, s_k + 8 * 4 * w)))
    return events


def tx_items_lines(tl, items=None):
    """Expected transmit lines; an item the documents leave open (alt) lists both."""
    out = []
    for it in (tl.out if items is None else items):
        line = 'ABORT' if it['kind'] == 'abort' else bytes(it['payload']).hex()
        if it.get('alt'):
            line = 'ABORT|' + bytes(it['payload']).hex()
        out.append(line)
    return out


def synth_tx_stream(sc, tl, nbits):
    """An ideal transmitter's line stream for the expected items (selftests,
    loopback expectation)."""
    tx = tl.tx
    ones_idle = tx['idle'] == 'ones'
    w = hdlc.LineWriter()

    def idle_to(target):
        if ones_idle:
            if len(w) < target:
                w.ones(target - len(w))
        elif len(w) + 8 <= target:
            w.flags((target - len(w)) // 8)

    mf = tl.mf
    prev_end_closed = False
    for n, it in enumerate(tl.out):
        s = it['s']
        if prev_end_closed and len(w) >= s - 8 * (mf - 1) - 8:
            w.flags(mf - 1)
        else:
            if n and tl.out[n - 1]['kind'] == 'abort' and not ones_idle and len(w) < s - 8 * mf:
                # after a cut the line idles in ones: the frame starts at s, not before
                w.ones((s - 8 * mf - len(w)) % 8)
            idle_to(s - 8 * mf)
            w.flags(mf)
        if 'cut_bits' in it:
            # line lost inside the frame: its bits up to the loss, then all ones
            w.bits.extend(it['cut_bits'])
            w.ones(16)
            prev_end_closed = False
        elif it.get('cut'):
            # rst_ni: the frame's bits stop where the reset finds them
            body = hdlc.stuff_bytes(bytes(it['payload']) +
                                    hdlc.fcs_octets(it['payload'], tx['fcs']))[0]
            w.bits.extend(body[:max(0, min(len(body) - 1, it['e'] - len(w)))])
            w.ones(8)
            prev_end_closed = False
        elif it['kind'] == 'abort':
            k = max(0, min(len(it['payload']), int((it['e'] - len(w)) / 8.2)))
            if 'prefix' in it:
                k = it['prefix']
            w.data_bytes(it['payload'][:k])
            if it['wb']:
                w.abort()                   # abort command: 0xFE on the line
            # a reset finishes the symbol in the accumulator, then idle (ones)
            w.ones(8)
            prev_end_closed = False
        else:
            w.frame_body(it['payload'], tx['fcs'])
            w.flags(1)
            prev_end_closed = True
    idle_to(nbits)
    if len(w) < nbits:
        w.ones(nbits - len(w))
    del w.bits[nbits:]
    return w.bits


def synth_tx_lines(sc, timelines, nframes=None):
    nframes = nframes or sc.nframes
    cap = sc.tx_map.capacity(nframes)
    streams = {}
    for c, tl in timelines.items():
        streams[c] = synth_tx_stream(sc, tl, cap[c][nframes])
    return map_lines(sc.tx_map, streams, nframes), streams


# --- events -------------------------------------------------------------------------

def line_position(sc, chan, index):
    """(frame, line bit 0..8*S-1) of a receive channel's stream bit."""
    cap = sc.rx_cap[chan]
    f = frame_at(cap, index)
    k = index - cap[f]
    h = sc.rx_hwy[chan]
    for s, e in enumerate(sc.rx_map.table(h, f)):
        if e and e[0] == chan:
            n = bin(e[1]).count('1')
            if k < n:
                return f, 8 * s + [i for i in range(8) if (e[1] >> i) & 1][k]
            k -= n
    return f, 8 * sc.S - 1


def setup_events(sc, swaps, setup_cmds):
    ev = []
    for h in range(sc.H):
        ev.append((EV_LOA, 0, h, 0, 1.0))
    for h, d in swaps:
        ev.append((EV_MAP_SWAPPED, d, h, 0, 1.0))
    for op, d, c in setup_cmds:
        ev.append((EV_CMD_DONE, d, c, op, 0.5))
    return ev


def clk_loss_loa(events):
    """CLK_LOSS(1) makes the highway count as not aligned, so LOA(1) is
    posted with it; the LOA(0) of the realignment follows as for any
    alignment. Returns the LOA(1) events not already expected."""
    have = set((e[2], e[4]) for e in events if e[0] == EV_LOA and
               any(v is not None and v & 1 for v in info_values(e[3])))
    return [(EV_LOA, 0, e[2], 1, e[4]) for e in events
            if e[0] == EV_CLK_LOSS and info_first(e[3]) & 1 and (e[2], e[4]) not in have]


def info_values(info):
    return info if isinstance(info, tuple) else (info,)


def info_text(info):
    """INFO of an expected event: one value, or the values allowed as a/b;
    - stands for no event (it may be absent)."""
    if isinstance(info, tuple):
        return '/'.join('-' if v is None else '%04x' % v for v in info)
    return '%04x' % info


def info_first(info):
    return info[0] if isinstance(info, tuple) else info


def event_key(ev):
    t, d, c = ev[0], ev[1], ev[2]
    if t in (EV_LOA, EV_CLK_LOSS, EV_TXF_UFL):
        return (t, -1, c)
    if t == EV_OVERFLOW:
        return (t, -1, -1)
    return (t, d, c)
