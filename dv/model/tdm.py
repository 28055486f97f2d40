# Timeslot map timelines and the mapper/demapper between channel bit streams
# and highway lines (one byte per timeslot, bit 0 first on the line).

CONFIGS = {
    'linecard': {'H': 16, 'S': 128, 'C': 1024, 'units': 1024, 'settle_us': 20},
    'minimal': {'H': 2, 'S': 32, 'C': 8, 'units': 128, 'settle_us': 50},
}
FRAME_US = 125.0


def popcount(x):
    return bin(x).count('1')


def mask_positions(mask):
    return tuple(i for i in range(8) if (mask >> i) & 1)


_MASK_BITS = {}
_MASK_PACK = {}


def mask_bits(mask):
    """Table byte -> masked line bits (bytes of 0/1) in line order."""
    t = _MASK_BITS.get(mask)
    if t is None:
        pos = mask_positions(mask)
        t = [bytes((b >> i) & 1 for i in pos) for b in range(256)]
        _MASK_BITS[mask] = t
    return t


def mask_pack(mask):
    """Table masked bits (bytes of 0/1) -> byte with them at the mask positions."""
    t = _MASK_PACK.get(mask)
    if t is None:
        pos = mask_positions(mask)
        t = {}
        for v in range(1 << len(pos)):
            key = bytes((v >> k) & 1 for k in range(len(pos)))
            t[key] = sum(((v >> k) & 1) << p for k, p in enumerate(pos))
        _MASK_PACK[mask] = t
    return t


class MapTimeline:
    """One direction's map: per highway, versions (first frame, slot table).
    A slot table entry is (chan, mask) or None; mask 0 counts as unmapped."""

    def __init__(self, H, S):
        self.H = H
        self.S = S
        self.versions = {h: [(0, tuple([None] * S))] for h in range(H)}

    def set_initial(self, entries):
        """entries: {chan: (hwy, [(slot, mask), ...])}"""
        tables = {h: [None] * self.S for h in range(self.H)}
        for chan, (hwy, slots) in entries.items():
            for slot, mask in slots:
                if tables[hwy][slot] is not None:
                    raise ValueError('slot %d/%d mapped twice' % (hwy, slot))
                if mask & 0xFF:
                    tables[hwy][slot] = (chan, mask & 0xFF)
        self.versions = {h: [(0, tuple(tables[h]))] for h in range(self.H)}

    def table(self, h, frame):
        vers = self.versions[h]
        t = vers[0][1]
        for f0, tab in vers:
            if f0 <= frame:
                t = tab
            else:
                break
        return t

    def chan_hwy(self):
        out = {}
        for h, vers in self.versions.items():
            for _, tab in vers:
                for e in tab:
                    if e:
                        if out.setdefault(e[0], h) != h:
                            raise ValueError('channel %d on two highways' % e[0])
        return out

    def change(self, h, frame, sets):
        """At frame, give each chan in sets its new [(slot, mask)] on highway h
        (empty list = unmapped). Slots a changed channel leaves become unmapped."""
        vers = self.versions[h]
        if frame <= vers[-1][0] and frame != vers[-1][0]:
            raise ValueError('map changes out of order on highway %d' % h)
        tab = list(vers[-1][1])
        chans = set(sets)
        for s, e in enumerate(tab):
            if e and e[0] in chans:
                tab[s] = None
        for chan, slots in sets.items():
            for slot, mask in slots:
                if tab[slot] is not None:
                    raise ValueError('change at frame %d: slot %d/%d busy' % (frame, h, slot))
                if mask & 0xFF:
                    tab[slot] = (chan, mask & 0xFF)
        if vers[-1][0] == frame:
            vers[-1] = (frame, tuple(tab))
        else:
            vers.append((frame, tuple(tab)))

    def entries_at(self, h, frame):
        """{chan: [(slot, mask)]} on highway h at frame."""
        out = {}
        for s, e in enumerate(self.table(h, frame)):
            if e:
                out.setdefault(e[0], []).append((s, e[1]))
        return out

    def capacity(self, nframes):
        """{chan: cap} with cap[f] = channel bits before frame f (f = 0..nframes)."""
        caps = {}
        for h, vers in self.versions.items():
            ranges = []
            chans = set()
            for vi, (f0, tab) in enumerate(vers):
                f1 = vers[vi + 1][0] if vi + 1 < len(vers) else nframes
                per = {}
                for e in tab:
                    if e:
                        per[e[0]] = per.get(e[0], 0) + popcount(e[1])
                chans.update(per)
                ranges.append((f0, min(f1, nframes), per))
            for c in chans:
                arr = [0] * (nframes + 1)
                acc = 0
                for f0, f1, per in ranges:
                    n = per.get(c, 0)
                    for f in range(f0, f1):
                        acc += n
                        arr[f + 1] = acc
                caps[c] = arr
        return caps


def map_lines(timeline, streams, nframes, unused_fill=None, hwys=None):
    """Lay channel streams (sequences of 0/1) into highway lines. Bits past a
    stream's end are ones; unused_fill(h, f, s) gives the unmasked bits of a
    mapped slot (default ones)."""
    S = timeline.S
    ptr = {c: 0 for c in streams}
    packed = {c: bytes(st) for c, st in streams.items()}
    lines = {}
    for h in range(timeline.H) if hwys is None else hwys:
        buf = bytearray(b'\xff' * (nframes * S))
        vers = timeline.versions[h]
        for vi, (f0, tab) in enumerate(vers):
            f1 = vers[vi + 1][0] if vi + 1 < len(vers) else nframes
            entries = [(s, e[0], e[1], popcount(e[1]), mask_pack(e[1]), (~e[1]) & 0xFF)
                       for s, e in enumerate(tab) if e]
            for f in range(f0, min(f1, nframes)):
                base = f * S
                for s, c, mask, n, pack, inv in entries:
                    st = packed.get(c)
                    fill = 0xFF if unused_fill is None else unused_fill(h, f, s) | mask
                    if st is None:
                        buf[base + s] = fill
                        continue
                    p = ptr[c]
                    chunk = st[p:p + n]
                    if len(chunk) < n:
                        chunk = chunk + b'\x01' * (n - len(chunk))
                    ptr[c] = p + n
                    buf[base + s] = (fill & inv) | pack[chunk]
        lines[h] = buf
    return lines


def demap(timeline, lines, chans=None):
    """Recover each channel's bit stream (bytes of 0/1) from highway lines."""
    S = timeline.S
    parts = {}
    for h in range(timeline.H):
        buf = lines.get(h)
        if buf is None:
            continue
        nframes = len(buf) // S
        vers = timeline.versions[h]
        for vi, (f0, tab) in enumerate(vers):
            f1 = vers[vi + 1][0] if vi + 1 < len(vers) else nframes
            entries = [(s, parts.setdefault(e[0], []), mask_bits(e[1]))
                       for s, e in enumerate(tab)
                       if e and (chans is None or e[0] in chans)]
            for f in range(f0, min(f1, nframes)):
                base = f * S
                for s, acc, tb in entries:
                    acc.append(tb[buf[base + s]])
    return {c: b''.join(p) for c, p in parts.items()}


def read_hex(path):
    with open(path) as fh:
        text = fh.read()
    if '#' in text:
        text = '\n'.join(line.split('#', 1)[0] for line in text.splitlines())
    return bytearray.fromhex(text)


def write_hex(path, data):
    with open(path, 'w') as fh:
        fh.write('\n'.join('%02x' % b for b in data))
        fh.write('\n')
