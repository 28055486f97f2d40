# HDLC framing at bit level: FCS-16/FCS-32, zero insertion, a line writer for
# one channel's bit stream and an independent bit-level receiver.
import binascii
import re
import struct
import zlib

FLAG = (0, 1, 1, 1, 1, 1, 1, 0)        # 0x7E, LSB first
ABORT = (0, 1, 1, 1, 1, 1, 1, 1)       # 0xFE, LSB first: a zero then seven ones
FCS16_GOOD = 0xF0B8                    # register after data + FCS, no final XOR
FCS32_GOOD = 0xDEBB20E3
POLY = {16: 0x8408, 32: 0xEDB88320}
MASK = {16: 0xFFFF, 32: 0xFFFFFFFF}
MAX_COUNT = 16383                      # LENGTH and len saturate here

BITS8 = [tuple((b >> i) & 1 for i in range(8)) for b in range(256)]


def _table16():
    table = []
    for i in range(256):
        r = i
        for _ in range(8):
            r = (r >> 1) ^ 0x8408 if r & 1 else r >> 1
        table.append(r)
    return table


T16 = _table16()


REV8 = bytes(int('{:08b}'.format(b)[::-1], 2) for b in range(256))


def _rev16(v):
    return REV8[v & 0xFF] << 8 | REV8[v >> 8]


def crc16_reg(data, reg=0xFFFF):
    """Reflected CRC-16 (0x8408) register after data. The reflected register
    over the data is the MSB-first CCITT register over bit-reversed octets,
    reversed: binascii.crc_hqx does the latter in C."""
    return _rev16(binascii.crc_hqx(bytes(data).translate(REV8), _rev16(reg)))


def crc16_reg_table(data, reg=0xFFFF):
    for b in data:
        reg = (reg >> 8) ^ T16[(reg ^ b) & 0xFF]
    return reg


def crc32_reg(data, reg=0xFFFFFFFF):
    # zlib keeps the complemented register
    return zlib.crc32(bytes(data), reg ^ 0xFFFFFFFF) ^ 0xFFFFFFFF


def crc_reg(data, width, reg=None):
    if width == 16:
        return crc16_reg(data, 0xFFFF if reg is None else reg)
    return crc32_reg(data, 0xFFFFFFFF if reg is None else reg)


def crc_bits(bits, width, reg=None):
    poly = POLY[width]
    reg = MASK[width] if reg is None else reg
    for b in bits:
        x = (reg ^ b) & 1
        reg >>= 1
        if x:
            reg ^= poly
    return reg


def fcs16(data):
    return crc16_reg(data) ^ 0xFFFF


def fcs32(data):
    return zlib.crc32(bytes(data))


def fcs_octets(data, width):
    """FCS in line order: complemented register, least significant octet first."""
    if width == 16:
        v = fcs16(data)
        return bytes((v & 0xFF, v >> 8))
    return struct.pack('<I', fcs32(data))


def fcs_good(octets, width):
    if width == 16:
        return crc16_reg(octets) == FCS16_GOOD
    return crc32_reg(octets) == FCS32_GOOD


def bytes_to_bits(data):
    out = []
    for b in data:
        out.extend(BITS8[b])
    return out


def bits_to_bytes(bits):
    out = bytearray()
    for i in range(0, len(bits) - 7, 8):
        v = 0
        for k in range(8):
            v |= bits[i + k] << k
        out.append(v)
    return bytes(out)


def _stuff_table():
    table = []
    for run in range(5):
        row = []
        for b in range(256):
            out = []
            r = run
            for i in range(8):
                bit = (b >> i) & 1
                out.append(bit)
                if bit:
                    r += 1
                    if r == 5:
                        out.append(0)
                        r = 0
                else:
                    r = 0
            row.append((tuple(out), r))
        table.append(row)
    return table


STUFF = _stuff_table()


BITSTR = ['{:08b}'.format(b)[::-1] for b in range(256)]
_FROM_CHARS = bytes.maketrans(b'01', b'\x00\x01')
_FIVE = re.compile('11111')


def stuff_bytes(data, run=0):
    """Zero insertion after five ones; the run carries in and out. Returns
    the line bits (bytes of 0/1) and the run left."""
    text = '1' * run + ''.join([BITSTR[b] for b in data])
    text = _FIVE.sub('111110', text)[run:]
    tail = len(text) - len(text.rstrip('1'))
    if tail == len(text):
        tail += run
    return text.encode('ascii').translate(_FROM_CHARS), tail


def stuff_bytes_table(data, run=0):
    out = []
    for b in data:
        bits, run = STUFF[run][b]
        out.extend(bits)
    return out, run


def stuff_bits(bits, run=0):
    out = []
    for bit in bits:
        out.append(bit)
        if bit:
            run += 1
            if run == 5:
                out.append(0)
                run = 0
        else:
            run = 0
    return out, run


def destuff(bits):
    """Remove inserted zeros from a stream that holds no flag or abort."""
    out = []
    ones = 0
    for b in bits:
        if b:
            ones += 1
            out.append(1)
        else:
            if ones != 5:
                out.append(0)
            ones = 0
    return out


class LineWriter:
    """Builds one channel's line bit stream: flags, idle, frames, aborts."""

    def __init__(self):
        self.bits = []
        self.run = 0

    def __len__(self):
        return len(self.bits)

    def flags(self, n=1, share_zero=False):
        if n <= 0:
            return
        if share_zero:
            # 0111111 0111111 ... 0: consecutive flags share their zeros
            self.bits.append(0)
            for _ in range(n):
                self.bits.extend((1, 1, 1, 1, 1, 1, 0))
        else:
            for _ in range(n):
                self.bits.extend(FLAG)
        self.run = 0

    def ones(self, n):
        self.bits.extend([1] * n)
        self.run = 0

    def abort(self):
        self.bits.extend(ABORT)
        self.run = 0

    def data_bytes(self, data):
        bits, self.run = stuff_bytes(data, self.run)
        self.bits.extend(bits)

    def data_bits(self, bits):
        out, self.run = stuff_bits(bits, self.run)
        self.bits.extend(out)

    def frame_body(self, payload, width, extra_bits=(), bad_fcs=False,
                   abort_after=None, raw_bits=None):
        """Data and FCS (or the abort) of one frame, without the flags."""
        if raw_bits is not None:
            self.data_bits(raw_bits)
            return
        if abort_after is not None:
            self.data_bytes(payload[:abort_after])
            self.abort()
            return
        if extra_bits:
            data_bits = bytes_to_bits(payload) + list(extra_bits)
            v = crc_bits(data_bits, width) ^ MASK[width]
            if bad_fcs:
                v ^= 1
            self.data_bits(data_bits + [(v >> i) & 1 for i in range(width)])
            return
        fcs = bytearray(fcs_octets(payload, width))
        if bad_fcs:
            fcs[0] ^= 0x01
        self.data_bytes(bytes(payload) + bytes(fcs))


STOPPED, HUNT, OPEN = 0, 1, 2


class RxFrame:
    __slots__ = ('kind', 'octets', 'tail_n', 'first', 'end', 'octet_pos',
                 'flags_before')

    def __init__(self, kind, octets, tail_n, first, end, octet_pos, flags_before):
        self.kind = kind              # 'close', 'abort' (seven ones), 'cmd_abort'
        self.octets = octets          # committed whole octets
        self.tail_n = tail_n          # committed bits past the last whole octet
        self.first = first            # stream index of the first committed bit
        self.end = end                # stream index of the closing or aborting bit
        self.octet_pos = octet_pos    # stream index at which each octet committed
        self.flags_before = flags_before

    @property
    def nbits(self):
        return 8 * len(self.octets) + self.tail_n


class Receiver:
    """Bit-level HDLC receiver as the receive engine defines it: ones run,
    seven-bit hold-back, a frame exists from its first committed bit."""

    def __init__(self, state=HUNT, record_pos=False):
        self.state = state
        self.ones = 0
        self.hold = 0
        self.hold_n = 0
        self.stop_req = False
        self.stopped_at = None        # stream index just past the bit that ended a stop
        self.flags_run = 0
        self.record_pos = record_pos
        self.frames = []
        self._clear()

    def _clear(self):
        self.octets = bytearray()
        self.cur = 0
        self.cur_n = 0
        self.first = -1
        self.pos = [] if self.record_pos else None
        self.fl_before = 0

    def _emit(self, kind, end):
        self.frames.append(RxFrame(kind, bytes(self.octets), self.cur_n,
                                   self.first, end, self.pos, self.fl_before))

    def command(self, op, index):
        """Command token at stream index (applied before that bit)."""
        if op == 'start':
            # a start on a running channel changes nothing: the ones run is kept, so a
            # stuffed zero after it is still removed (requirements, framing)
            if self.state == STOPPED:
                self.ones = 0
                self.state = HUNT
                self.hold = self.hold_n = 0
                self._clear()
        elif op == 'stop':
            if self.state == HUNT:
                self.state = STOPPED
            elif self.state == OPEN:
                self.stop_req = True
        elif op == 'abort':
            self.ones = 0
            if self.state == OPEN and self.first >= 0:
                self._emit('cmd_abort', index)
            self.state = STOPPED
            self.stop_req = False
            self.hold = self.hold_n = 0
            self._clear()
        elif op == 'reset':
            self.ones = 0
            self.state = STOPPED
            self.stop_req = False
            self.hold = self.hold_n = 0
            self._clear()
        elif op == 'kick':
            pass
        else:
            raise ValueError(op)

    def run(self, bits, start=0, end=None):
        if end is None:
            end = len(bits)
        if self.state == STOPPED:
            return
        st = self.state
        ones = self.ones
        hold = self.hold
        hold_n = self.hold_n
        octets = self.octets
        cur = self.cur
        cur_n = self.cur_n
        first = self.first
        pos = self.pos
        rec = self.record_pos
        i = start
        while i < end:
            b = bits[i]
            if b:
                if ones >= 6:
                    if ones == 6:
                        ones = 7
                        self.flags_run = 0
                        if st == OPEN:
                            if first >= 0:
                                self.cur, self.cur_n, self.first = cur, cur_n, first
                                self._emit('abort', i)
                            self._clear()
                            octets, cur, cur_n, first, pos = self.octets, 0, 0, -1, self.pos
                            hold = hold_n = 0
                            if self.stop_req:
                                self.stop_req = False
                                st = STOPPED
                                i += 1
                                self.stopped_at = i
                                break
                            st = HUNT
                    i += 1
                    continue
                ones += 1
            else:
                if ones == 5:
                    ones = 0
                    i += 1
                    continue
                if ones == 6:
                    ones = 0
                    if st == OPEN and first >= 0:
                        self.cur, self.cur_n, self.first = cur, cur_n, first
                        self._emit('close', i)
                        self._clear()
                        octets, cur, cur_n, first, pos = self.octets, 0, 0, -1, self.pos
                        self.flags_run = 1
                    else:
                        self.flags_run += 1
                    hold = hold_n = 0
                    if st == OPEN and self.stop_req:
                        self.stop_req = False
                        st = STOPPED
                        i += 1
                        self.stopped_at = i
                        break
                    st = OPEN
                    i += 1
                    continue
                if ones == 7:
                    # a zero after an abort or idle only ends the run
                    ones = 0
                    i += 1
                    continue
                ones = 0
            if st != OPEN:
                i += 1
                continue
            if hold_n == 7:
                c = (hold >> 6) & 1
                hold = ((hold << 1) | b) & 0x7F
                if first < 0:
                    first = i
                    self.fl_before = self.flags_run
                cur |= c << cur_n
                cur_n += 1
                if cur_n == 8:
                    octets.append(cur)
                    cur = 0
                    cur_n = 0
                    if rec:
                        pos.append(i)
            else:
                hold = (hold << 1) | b
                hold_n += 1
            i += 1
        self.state = st
        self.ones = ones
        self.hold = hold
        self.hold_n = hold_n
        self.cur = cur
        self.cur_n = cur_n
        self.first = first


def decode(bits, state=HUNT, commands=(), record_pos=False):
    """Decode one channel's stream; commands are (stream index, op), sorted."""
    rx = Receiver(state, record_pos)
    at = 0
    for index, op in commands:
        index = max(at, min(index, len(bits)))
        rx.run(bits, at, index)
        # a stop_req that fired mid-segment leaves the rest ignored
        rx.command(op, index)
        at = index
    rx.run(bits, at, len(bits))
    return rx.frames


def frame_fields(frame, width, max_len):
    """Engine status fields of a decoded frame (before pool and DMA effects)."""
    octets = min(len(frame.octets), MAX_COUNT)
    limit = max_len or MAX_COUNT
    if frame.kind == 'close':
        non_octet = frame.tail_n != 0
        fcs_err = non_octet or not fcs_good(frame.octets, width)
        len_viol = octets < width // 8 + 1 or octets > limit
        abort = False
    else:
        non_octet = fcs_err = False
        len_viol = octets > limit
        abort = True
    return {'stored': min(octets, limit), 'fcs_err': fcs_err, 'abort': abort,
            'non_octet': non_octet, 'len_viol': len_viol}


def status_word(length, fcs_err=False, abort=False, non_octet=False,
                len_viol=False, overrun=False):
    word = (length & 0x3FFF) | (fcs_err << 16) | (abort << 17) | \
        (non_octet << 18) | (len_viol << 19) | (overrun << 20)
    if fcs_err or abort or non_octet or len_viol or overrun:
        word |= 1 << 30
    return word


_TO_CHARS = bytes.maketrans(b'\x00\x01', b'01')
_RUN5 = re.compile('1{5,}')


def bit_string(bits):
    """'0'/'1' text of a bit sequence (list or bytes of 0/1)."""
    if isinstance(bits, str):
        return bits
    return bytes(bits).translate(_TO_CHARS).decode('ascii')


def _octets(committed):
    n = len(committed) // 8
    val = int(committed[:8 * n][::-1], 2) if n else 0
    return val.to_bytes(n, 'little'), len(committed) - 8 * n


def decode_fast(bits):
    """Same result as decode() with no commands, working on runs of five or
    more ones: 5 then 0 is a stuffed zero, 6 then 0 a flag, 7 an abort.
    Committed bits are the entered bits less the last seven (the hold-back)."""
    s = bit_string(bits)
    frames = []
    state = HUNT
    entered = []
    start = 0
    pos = 0
    flags_run = 0
    flags_open = 0
    end = len(s)
    for m in _RUN5.finditer(s):
        a, b = m.span()
        r = b - a
        if r == 5:
            if b < end:
                if state == OPEN:
                    entered.append(s[pos:b])
                pos = b + 1
            continue
        if r == 6:
            if b >= end:
                break
            if state == OPEN:
                entered.append(s[pos:b])
                bits_in = ''.join(entered)
                if len(bits_in) > 7:
                    octets, tail = _octets(bits_in[:-7])
                    frames.append(RxFrame('close', octets, tail, start, b, None, flags_open))
                    flags_run = 1
                else:
                    flags_run += 1
            else:
                flags_run += 1
            state = OPEN
            entered = []
            pos = start = b + 1
            flags_open = flags_run
            continue
        # seven or more ones: abort at the seventh
        if state == OPEN:
            entered.append(s[pos:a + 6])
            bits_in = ''.join(entered)
            if len(bits_in) > 7:
                octets, tail = _octets(bits_in[:-7])
                frames.append(RxFrame('abort', octets, tail, start, a + 6, None, flags_open))
        flags_run = 0
        state = HUNT
        entered = []
        pos = b + 1
    return frames
