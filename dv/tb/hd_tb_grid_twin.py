#!/usr/bin/env python3
# =============================================================================
# hd_tb_grid_twin.py
# Twin of a codestream moved towards the grid origin
# =============================================================================
# ffmpeg 7.1 refuses a reference grid beyond its picture-size check and
# OpenJPEG 2.5 one with coordinates above INT_MAX. The twin moves the image
# and tile origins in SIZ down by a multiple of the largest precinct step
# on the reference grid, 2^(PP + N - r) over every component and resolution
# of every COD and COC. Tile, band, code-block and precinct bounds and the
# sample parities then move by whole steps, so every packet stays the same
# byte for byte. A grid of one tile across (or down) gets its tile origin at
# the image origin, which keeps that tile.
import sys


def u8(data, pos):
    return data[pos]


def u16(data, pos):
    return data[pos] << 8 | data[pos + 1]


def u32(data, pos):
    return u16(data, pos) << 16 | u16(data, pos + 2)


def put32(data, pos, value):
    data[pos:pos + 4] = value.to_bytes(4, "big")


def coding_steps(data, pos, length, components):
    # Largest step exponents of one COD or COC segment, in x and in y
    marker = u16(data, pos)
    body = pos + 4
    if marker == 0xFF52:
        style = u8(data, body)
        spcod = body + 5
    else:
        index_bytes = 1 if components < 257 else 2
        style = u8(data, body + index_bytes)
        spcod = body + index_bytes + 1
    levels = u8(data, spcod)
    step_x = step_y = 0
    for r in range(levels + 1):
        if style & 1:
            size = u8(data, spcod + 5 + r)
            ppx, ppy = size & 0xF, size >> 4
        else:
            ppx = ppy = 15
        step_x = max(step_x, ppx + levels - r)
        step_y = max(step_y, ppy + levels - r)
    return step_x, step_y


def header_steps(data, pos, end, components, steps):
    # Segments from pos up to SOT or SOD; returns the position reached
    while pos < end and u16(data, pos) not in (0xFF90, 0xFF93):
        marker, length = u16(data, pos), u16(data, pos + 2)
        if marker in (0xFF52, 0xFF53):
            step_x, step_y = coding_steps(data, pos, length, components)
            steps[0] = max(steps[0], step_x)
            steps[1] = max(steps[1], step_y)
        pos += 2 + length
    return pos


def main():
    if len(sys.argv) != 3:
        print("usage: hd_tb_grid_twin.py IN.j2k OUT.j2k")
        return 2
    data = bytearray(open(sys.argv[1], "rb").read())
    if u16(data, 0) != 0xFF4F or u16(data, 2) != 0xFF51:
        print("GRID TWIN ERROR %s: no SOC and SIZ" % sys.argv[1])
        return 1

    # steps of the main header and of every tile-part header
    siz = 2
    components = u16(data, siz + 38)
    steps = [0, 0]
    pos = header_steps(data, 2, len(data), components, steps)
    while pos + 12 <= len(data) and u16(data, pos) == 0xFF90:
        psot = u32(data, pos + 6)
        header_steps(data, pos + 12, pos + psot, components, steps)
        pos += psot
    if pos + 2 != len(data) or u16(data, pos) != 0xFFD9:
        print("GRID TWIN ERROR %s: tile-parts do not end on EOC" % sys.argv[1])
        return 1

    # image and tile origins, per axis
    moves = []
    for axis in range(2):
        size_at = siz + 6 + 4 * axis
        origin_at = size_at + 8
        tile_size_at = size_at + 16
        tile_origin_at = size_at + 24
        size, origin = u32(data, size_at), u32(data, origin_at)
        tile_size, tile_origin = u32(data, tile_size_at), u32(data, tile_origin_at)
        one_tile = tile_origin + tile_size >= size
        anchor = origin if one_tile else tile_origin
        move = (anchor >> steps[axis]) << steps[axis]
        put32(data, size_at, size - move)
        put32(data, origin_at, origin - move)
        if one_tile:
            put32(data, tile_origin_at, origin - move)
            put32(data, tile_size_at, size - origin)
        else:
            put32(data, tile_origin_at, tile_origin - move)
        moves.append(move)
    open(sys.argv[2], "wb").write(data)
    print("GRID TWIN %s: x down by 0x%08X, y down by 0x%08X, steps 2^%d and 2^%d"
          % (sys.argv[2], moves[0], moves[1], steps[0], steps[1]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
