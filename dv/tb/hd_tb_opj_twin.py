#!/usr/bin/env python3
# =============================================================================
# hd_tb_opj_twin.py
# Twin of a reversible RCT codestream for OpenJPEG: MCT cleared in every COD
# and components 0 to 2 one bit deeper in SIZ
# =============================================================================
# OpenJPEG 2.5 refuses MCT when components 0 to 2 have other level counts.
# The twin holds the same packets, so OpenJPEG returns the RCT outputs Y, U
# and V, and the testbench applies the inverse RCT of T.800 G.2 itself. U and
# V need one bit more than the source, so the twin declares it; the
# precision of a reversible component enters only the DC level shift and the
# output clamp, never the coefficients.
import sys


def u16(data, pos):
    return data[pos] << 8 | data[pos + 1]


def u32(data, pos):
    return u16(data, pos) << 16 | u16(data, pos + 2)


def clear_mct(data, pos, end):
    # Marker segments from pos up to SOT or SOD; returns the COD count
    cods = 0
    while pos < end and u16(data, pos) not in (0xFF90, 0xFF93):
        marker, length = u16(data, pos), u16(data, pos + 2)
        if marker == 0xFF52:
            data[pos + 8] = 0
            cods += 1
        elif marker == 0xFF51:
            for c in range(min(3, u16(data, pos + 38))):
                ssiz = pos + 40 + 3 * c
                if (data[ssiz] & 0x7F) + 1 >= 38:
                    raise ValueError("component %d is too deep for a deeper twin" % c)
                data[ssiz] += 1
        pos += 2 + length
    return pos, cods


def main():
    if len(sys.argv) != 3:
        print("usage: hd_tb_opj_twin.py IN.j2k OUT.j2k")
        return 2
    data = bytearray(open(sys.argv[1], "rb").read())
    if u16(data, 0) != 0xFF4F or u16(data, 2) != 0xFF51:
        print("OPJ TWIN ERROR %s: no SOC and SIZ" % sys.argv[1])
        return 1
    pos, cods = clear_mct(data, 2, len(data))
    while pos + 12 <= len(data) and u16(data, pos) == 0xFF90:
        psot = u32(data, pos + 6)
        _, more = clear_mct(data, pos + 12, pos + psot)
        cods += more
        pos += psot
    if pos + 2 != len(data) or u16(data, pos) != 0xFFD9:
        print("OPJ TWIN ERROR %s: tile-parts do not end on EOC" % sys.argv[1])
        return 1
    open(sys.argv[2], "wb").write(data)
    print("OPJ TWIN %s: MCT cleared in %d COD segments, components 0 to 2 one bit deeper"
          % (sys.argv[2], cods))
    return 0


if __name__ == "__main__":
    sys.exit(main())
