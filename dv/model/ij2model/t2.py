# Tier-2 packet headers

from .t1 import CBS_TERMALL

SOP = b'\xff\x91'
EPH = b'\xff\x92'


class BitWriter:
    def __init__(self):
        self.data = bytearray()
        self.current = 0
        self.count = 0
        self.capacity = 8

    def _emit(self):
        self.data.append(self.current)
        self.capacity = 7 if self.current == 0xFF else 8
        self.current = 0
        self.count = 0

    def put(self, bit):
        self.current = (self.current << 1) | bit
        self.count += 1
        if self.count == self.capacity:
            self._emit()

    def put_bits(self, value, width):
        for shift in range(width - 1, -1, -1):
            self.put((value >> shift) & 1)

    def finish(self):
        if self.count:
            self.current <<= self.capacity - self.count
            self._emit()
        if self.data and self.data[-1] == 0xFF:
            self.data.append(0)
        return bytes(self.data)


class BitReader:
    """Header bits from a byte position, skipping the stuffed bit after 0xFF."""

    def __init__(self, data, position):
        self.data = data
        self.position = position
        self.current = 0
        self.left = 0

    def bit(self):
        if self.left == 0:
            if self.position >= len(self.data):
                raise ValueError('packet header runs past the tile-part')
            stuffed = self.current == 0xFF
            self.current = self.data[self.position]
            self.position += 1
            self.left = 7 if stuffed else 8
        self.left -= 1
        return (self.current >> self.left) & 1

    def bits(self, width):
        value = 0
        for _ in range(width):
            value = value << 1 | self.bit()
        return value

    def finish(self):
        """Byte position after the header, past a closing 0x00 that follows 0xFF."""
        self.left = 0
        if self.current == 0xFF:
            self.position += 1
        return self.position


class TagTree:
    def __init__(self, columns, rows, values):
        self.levels = []
        width, height = columns, rows
        current = list(values)
        while True:
            self.levels.append((width, height, current))
            if width <= 1 and height <= 1:
                break
            parent_width = (width + 1) // 2
            parent_height = (height + 1) // 2
            parent = []
            for py in range(parent_height):
                for px in range(parent_width):
                    children = [current[y * width + x]
                                for y in range(2 * py, min(2 * py + 2, height))
                                for x in range(2 * px, min(2 * px + 2, width))]
                    parent.append(min(children))
            width, height, current = parent_width, parent_height, parent
        self.low = [[0] * len(level[2]) for level in self.levels]
        self.known = [[False] * len(level[2]) for level in self.levels]

    def path(self, x, y):
        return [(depth, (y >> depth) * self.levels[depth][0] + (x >> depth))
                for depth in range(len(self.levels))]

    def decode(self, reader, x, y, threshold):
        """Read the leaf at (x, y) against the threshold; its value, or None when above."""
        low = 0
        for depth, node in reversed(self.path(x, y)):
            if low > self.low[depth][node]:
                self.low[depth][node] = low
            else:
                low = self.low[depth][node]
            while low < threshold and not self.known[depth][node]:
                if reader.bit():
                    self.known[depth][node] = True
                else:
                    low += 1
            self.low[depth][node] = low
        return low if self.known[0][self.path(x, y)[0][1]] else None

    def encode(self, writer, x, y, threshold):
        """Code the leaf at (x, y) against the threshold, root first."""
        path = []
        for depth in range(len(self.levels)):
            width = self.levels[depth][0]
            path.append((depth, (y >> depth) * width + (x >> depth)))
        low = 0
        for depth, node in reversed(path):
            value = self.levels[depth][2][node]
            if low > self.low[depth][node]:
                self.low[depth][node] = low
            else:
                low = self.low[depth][node]
            while low < threshold:
                if low >= value:
                    if not self.known[depth][node]:
                        writer.put(1)
                        self.known[depth][node] = True
                    break
                writer.put(0)
                low += 1
            self.low[depth][node] = low


def put_pass_count(writer, count):
    if count == 1:
        writer.put(0)
    elif count == 2:
        writer.put_bits(0b10, 2)
    elif count <= 5:
        writer.put_bits(0b11, 2)
        writer.put_bits(count - 3, 2)
    elif count <= 36:
        writer.put_bits(0b1111, 4)
        writer.put_bits(count - 6, 5)
    else:
        writer.put_bits(0b111111111, 9)
        writer.put_bits(count - 37, 7)


def get_pass_count(reader):
    if not reader.bit():
        return 1
    if not reader.bit():
        return 2
    value = reader.bits(2)
    if value < 3:
        return 3 + value
    value = reader.bits(5)
    if value < 31:
        return 6 + value
    return 37 + reader.bits(7)


def floor_log2(value):
    return value.bit_length() - 1


class PrecinctState:
    """Tier-2 state of one resolution of a tile."""

    def __init__(self, subband_grids, allocation, num_layers):
        self.subbands = []
        for columns, rows, grid in subband_grids:
            if not grid:
                continue
            first = []
            for block in grid:
                layers = allocation[block.k]
                first.append(next((l for l in range(num_layers)
                                   if layers[l] > (layers[l - 1] if l else 0)),
                                  num_layers))
            inclusion = TagTree(columns, rows, first)
            zero_planes = TagTree(columns, rows, [b.code.zbp for b in grid])
            self.subbands.append((grid, inclusion, zero_planes))
        self.included = {}
        self.lblock = {}


def segments_of(block, start, end, style):
    """Codeword segments (pass count, length) of passes start..end-1."""
    passes = block.code.passes
    offset = passes[start - 1].length if start else 0
    if style & CBS_TERMALL:
        segments = []
        for p in range(start, end):
            segments.append((1, passes[p].length - offset))
            offset = passes[p].length
        return segments
    return [(end - start, passes[end - 1].length - offset)]


def packet_header(state, layer, allocation, style):
    """Header bytes and body pieces (k, offset, length) of one packet."""
    writer = BitWriter()
    pieces = []
    contributes = any(
        allocation[b.k][layer] > (allocation[b.k][layer - 1] if layer else 0)
        for grid, _, _ in state.subbands for b in grid)
    if not contributes:
        writer.put(0)
        return writer.finish(), pieces
    writer.put(1)
    for grid, inclusion, zero_planes in state.subbands:
        for block in grid:
            k = block.k
            start = allocation[k][layer - 1] if layer else 0
            end = allocation[k][layer]
            if k in state.included:
                writer.put(1 if end > start else 0)
            else:
                inclusion.encode(writer, block.bx, block.by, layer + 1)
            if end == start:
                continue
            if k not in state.included:
                state.included[k] = True
                state.lblock[k] = 3
                zero_planes.encode(writer, block.bx, block.by, 1 << 30)
            put_pass_count(writer, end - start)

            # grow Lblock until every segment length fits
            segments = segments_of(block, start, end, style)
            lblock = state.lblock[k]
            while any(length >> (lblock + floor_log2(count))
                      for count, length in segments):
                lblock += 1
                writer.put(1)
            writer.put(0)
            state.lblock[k] = lblock
            for count, length in segments:
                writer.put_bits(length, lblock + floor_log2(count))
            offset = block.code.passes[start - 1].length if start else 0
            pieces.append((k, offset, block.code.passes[end - 1].length - offset))
    return writer.finish(), pieces


class Packet:
    __slots__ = ('index', 'layer', 'res', 'header', 'pieces', 'data')


def tile_packets(blocks, grids, levels, allocation, num_layers, progression,
                 style=0, sop=False, eph=False, close=None):
    """Packets of a tile in progression order (0 LRCP, 2 RPCL). From packet number close on,
    every packet is sent empty, as a tier-2 fault closes the tile."""
    by_res = [[] for _ in range(levels + 1)]
    for index, grid in enumerate(grids):
        res = 0 if index == 0 else (index - 1) // 3 + 1
        by_res[res].append(grid)
    states = [PrecinctState(by_res[r], allocation, num_layers)
              for r in range(levels + 1)]
    if progression == 0:
        order = [(l, r) for l in range(num_layers) for r in range(levels + 1)]
    else:
        order = [(l, r) for r in range(levels + 1) for l in range(num_layers)]
    packets = []
    for layer, res in order:
        if close is not None and len(packets) >= close:
            header, pieces = bytes(1), []
        else:
            header, pieces = packet_header(states[res], layer, allocation, style)
        packet = Packet()
        packet.index = len(packets)
        packet.layer = layer
        packet.res = res
        packet.header = header
        packet.pieces = pieces
        data = bytearray()
        if sop:
            data += SOP + bytes((0, 4, (packet.index >> 8) & 0xFF,
                                 packet.index & 0xFF))
        data += header
        if eph:
            data += EPH
        for k, offset, length in pieces:
            data += blocks[k].code.codeword[offset:offset + length]
        packet.data = bytes(data)
        packets.append(packet)
    return packets


def expect_marker(data, position, marker, what):
    if data[position:position + 2] != marker:
        raise ValueError('%s missing at byte %d' % (what, position))


def read_packet(state, layer, data, position, layer_counts, style, sop, eph):
    """Parse one packet from position; add its new passes to layer_counts, return its end."""
    if sop:
        expect_marker(data, position, SOP, 'SOP')
        position += 6
    reader = BitReader(data, position)
    lengths = []
    if reader.bit():
        for grid, inclusion, zero_planes in state.subbands:
            for block in grid:
                k = block.k
                if k in state.included:
                    included = reader.bit()
                else:
                    included = inclusion.decode(reader, block.bx, block.by, layer + 1) is not None
                if not included:
                    continue
                if k not in state.included:
                    state.included[k] = True
                    state.lblock[k] = 3
                    zero_planes.decode(reader, block.bx, block.by, 1 << 30)
                count = get_pass_count(reader)
                while reader.bit():
                    state.lblock[k] += 1
                segments = [1] * count if style & CBS_TERMALL else [count]
                lengths += [reader.bits(state.lblock[k] + floor_log2(n)) for n in segments]
                layer_counts[k] += count
    position = reader.finish()
    if eph:
        expect_marker(data, position, EPH, 'EPH')
        position += 2
    return position + sum(lengths)


def read_tile_allocation(tile_part, blocks, grids, levels, num_layers, progression,
                         style=0, sop=False, eph=False):
    """Cumulative passes of every block per layer, and the bytes of each layer's packets,
    read back from the packet headers of a tile-part (SOT to the last packet)."""
    by_res = [[] for _ in range(levels + 1)]
    for index, grid in enumerate(grids):
        by_res[0 if index == 0 else (index - 1) // 3 + 1].append(grid)
    empty = [[0] * num_layers for _ in blocks]
    states = [PrecinctState(by_res[r], empty, num_layers) for r in range(levels + 1)]
    if progression == 0:
        order = [(l, r) for l in range(num_layers) for r in range(levels + 1)]
    else:
        order = [(l, r) for r in range(levels + 1) for l in range(num_layers)]

    # Packets start after SOD, behind any COM segments
    position = 12
    while tile_part[position:position + 2] == b'\xff\x64':
        position += 2 + int.from_bytes(tile_part[position + 2:position + 4], 'big')
    expect_marker(tile_part, position, b'\xff\x93', 'SOD')
    position += 2
    counts = [[0] * len(blocks) for _ in range(num_layers)]
    layer_bytes = [0] * num_layers
    for layer, res in order:
        end = read_packet(states[res], layer, tile_part, position, counts[layer], style, sop, eph)
        layer_bytes[layer] += end - position
        position = end
    if position != len(tile_part):
        raise ValueError('packets end at byte %d of a %d-byte tile-part' % (position, len(tile_part)))
    allocation = []
    for block in blocks:
        total = 0
        layers = []
        for layer in range(num_layers):
            total += counts[layer][block.k]
            layers.append(total)
        allocation.append(layers)
    return allocation, layer_bytes
