#!/usr/bin/env python3
# =============================================================================
# hd_tb_j2kwalk.py
# Independent packet walker for diagnosing a codestream that a decoder refuses
# =============================================================================
# Written from T.800 B.9, B.10 and B.12 and the encoder specification's
# geometry, not from the model: it reads the main and tile-part headers
# (COD and COC with their precedence), builds each tile's resolutions,
# precincts and code blocks, decodes every packet header (tag trees, pass
# counts, Lblock, codeword-segment lengths) in the progression's order, and
# checks that the packets of each tile fill its tile-parts exactly. It
# prints the widest length field of each tile (ffmpeg 7.1 refuses Lblock
# plus floor(log2 of the new passes) above 16). With --twin it writes the
# same packets in LRCP (or, with --prog 1, RLCP) order, one tile-part a
# tile, which a decoder with a progression fault can read.
import argparse, math, sys

def u16(d, p): return d[p] << 8 | d[p + 1]
def u32(d, p): return u16(d, p) << 16 | u16(d, p + 2)
def cdiv(a, b): return -((-a) // b)

class Bits:
    def __init__(self, d, p):
        self.d, self.p, self.buf, self.ct = d, p, 0, 0
    def bit(self):
        if self.ct == 0:
            self.ct = 7 if self.buf == 0xFF else 8
            self.buf = self.d[self.p]; self.p += 1
        self.ct -= 1
        return (self.buf >> self.ct) & 1
    def bits(self, n):
        v = 0
        for _ in range(n): v = v << 1 | self.bit()
        return v
    def align(self):
        if self.buf == 0xFF:
            self.buf = self.d[self.p]; self.p += 1
        self.ct = 0

class TagTree:
    def __init__(self, w, h):
        self.levels = []
        while True:
            self.levels.append((w, [[1 << 30, 0] for _ in range(w * h)]))
            if w * h <= 1: break
            w, h = cdiv(w, 2), cdiv(h, 2)
    def decode(self, bio, x, y, threshold):
        path = [nodes[(y >> lv) * w + (x >> lv)] for lv, (w, nodes) in enumerate(self.levels)]
        low = 0
        for node in reversed(path):
            if low > node[1]: node[1] = low
            else: low = node[1]
            while low < threshold and low < node[0]:
                if bio.bit(): node[0] = low
                else: low += 1
            node[1] = low
        return path[0][0] < threshold
    def value(self, bio, x, y):
        t = 1
        while not self.decode(bio, x, y, t): t += 1
        return t - 1

def numpasses(bio):
    if not bio.bit(): return 1
    if not bio.bit(): return 2
    n = bio.bits(2)
    if n != 3: return 3 + n
    n = bio.bits(5)
    if n != 31: return 6 + n
    return 37 + bio.bits(7)

def comp_values(b):
    levels = b[0]
    return dict(levels=levels, xcb=b[1] + 2, ycb=b[2] + 2, style=b[3], xform=b[4],
                pp=[(v & 15, v >> 4) for v in b[5:5 + levels + 1]])

def markers(d, p, end):
    out = []
    while p < end:
        m = u16(d, p)
        if m in (0xFF93, 0xFF90): break
        L = u16(d, p + 2)
        out.append((m, p, d[p + 4:p + 2 + L]))
        p += 2 + L
    return out, p

def coding(segs, nc, base=None):
    # COD and COC of one header over the coding values it starts from
    cod = dict(base[0]) if base else None
    comps = list(base[1]) if base else [None] * nc
    tile_cod = None
    for m, _, b in segs:
        if m == 0xFF52:
            tile_cod = dict(scod=b[0], prog=b[1], layers=u16(b, 2), mct=b[4])
            c0 = comp_values(b[5:])
    if tile_cod:
        cod = tile_cod
        comps = [c0] * nc
    for m, _, b in segs:
        if m == 0xFF53:
            c = b[0] if nc < 257 else u16(b, 0)
            comps[c] = comp_values(b[(1 if nc < 257 else 2) + 1:])
    return cod, comps

class Block:
    def __init__(self):
        self.included = False; self.lblock = 3; self.passes = 0; self.zbp = None; self.segs = []

def seg_max(style, segs):
    if style & 4: return 1
    if style & 1:
        if not segs: return 10
        return 2 if segs[-1][1] in (1, 10) else 1
    return 1 << 30

def tile_geometry(siz, cc, tx0, tx1, ty0, ty1):
    geo = []
    for c in range(siz['nc']):
        N = cc[c]['levels']; res = []
        for r in range(N + 1):
            s = 1 << (N - r)
            rx0, rx1, ry0, ry1 = cdiv(tx0, s), cdiv(tx1, s), cdiv(ty0, s), cdiv(ty1, s)
            PPx, PPy = cc[c]['pp'][r]
            npx = (cdiv(rx1, 1 << PPx) - (rx0 >> PPx)) if rx1 > rx0 else 0
            npy = (cdiv(ry1, 1 << PPy) - (ry0 >> PPy)) if ry1 > ry0 else 0
            sh = 1 if r else 0
            nb = N if r == 0 else N - r + 1
            precs = {}
            for py in range(npy if npx else 0):
                for px in range(npx):
                    bands = []
                    for bi, (xob, yob) in enumerate([(0, 0)] if r == 0 else [(1, 0), (0, 1), (1, 1)]):
                        ox = (xob << (nb - 1)) if nb else 0
                        oy = (yob << (nb - 1)) if nb else 0
                        bx0, bx1 = cdiv(tx0 - ox, 1 << nb), cdiv(tx1 - ox, 1 << nb)
                        by0, by1 = cdiv(ty0 - oy, 1 << nb), cdiv(ty1 - oy, 1 << nb)
                        xcb = min(cc[c]['xcb'], PPx - sh); ycb = min(cc[c]['ycb'], PPy - sh)
                        qx0 = ((rx0 >> PPx) + px) << (PPx - sh); qy0 = ((ry0 >> PPy) + py) << (PPy - sh)
                        x0, x1 = max(bx0, qx0), min(bx1, qx0 + (1 << (PPx - sh)))
                        y0, y1 = max(by0, qy0), min(by1, qy0 + (1 << (PPy - sh)))
                        if x1 <= x0 or y1 <= y0: continue
                        w = cdiv(x1, 1 << xcb) - (x0 >> xcb); h = cdiv(y1, 1 << ycb) - (y0 >> ycb)
                        bands.append(dict(band=bi, w=w, h=h, incl=TagTree(w, h), zbp=TagTree(w, h),
                                          blocks=[Block() for _ in range(w * h)]))
                    precs[(px, py)] = bands
            res.append(dict(rx0=rx0, ry0=ry0, PPx=PPx, PPy=PPy, npx=npx, npy=npy, precs=precs))
        geo.append(res)
    return geo

def packet_order(prog, layers, cc, geo, tx0, tx1, ty0, ty1):
    nc = len(cc)
    rmax = max(c['levels'] for c in cc)
    def raster(c, r):
        g = geo[c][r]
        return [(px, py) for py in range(g['npy']) for px in range(g['npx'])] if g['npx'] else []
    def at(c, r, x, y):
        N = cc[c]['levels']
        if r > N: return None
        g = geo[c][r]
        if not g['npx'] or not g['npy']: return None
        s = N - r
        okx = x % (1 << (g['PPx'] + s)) == 0 or (x == tx0 and (g['rx0'] << s) % (1 << (g['PPx'] + s)) != 0)
        oky = y % (1 << (g['PPy'] + s)) == 0 or (y == ty0 and (g['ry0'] << s) % (1 << (g['PPy'] + s)) != 0)
        if not (okx and oky): return None
        return ((cdiv(x, 1 << s) >> g['PPx']) - (g['rx0'] >> g['PPx']),
                (cdiv(y, 1 << s) >> g['PPy']) - (g['ry0'] >> g['PPy']))
    order = []
    if prog == 0:
        for l in range(layers):
            for r in range(rmax + 1):
                for c in range(nc):
                    if r <= cc[c]['levels']: order += [(l, r, c, p) for p in raster(c, r)]
    elif prog == 1:
        for r in range(rmax + 1):
            for l in range(layers):
                for c in range(nc):
                    if r <= cc[c]['levels']: order += [(l, r, c, p) for p in raster(c, r)]
    else:
        pos = [(x, y) for y in range(ty0, ty1) for x in range(tx0, tx1)]
        def emit(c, r, x, y):
            p = at(c, r, x, y)
            if p is not None: order.extend((l, r, c, p) for l in range(layers))
        if prog == 2:
            for r in range(rmax + 1):
                for x, y in pos:
                    for c in range(nc): emit(c, r, x, y)
        elif prog == 3:
            for x, y in pos:
                for c in range(nc):
                    for r in range(cc[c]['levels'] + 1): emit(c, r, x, y)
        elif prog == 4:
            for c in range(nc):
                for x, y in pos:
                    for r in range(cc[c]['levels'] + 1): emit(c, r, x, y)
    assert len(set(order)) == len(order), "a packet is visited twice"
    return order

def walk(path, report=print, verbose=False):
    d = open(path, 'rb').read()
    assert u16(d, 0) == 0xFF4F
    main, p = markers(d, 2, len(d))
    siz = None
    for m, _, b in main:
        if m == 0xFF51:
            v = [u32(b, 2 + 4 * i) for i in range(8)]
            siz = dict(zip("Xsiz Ysiz XOsiz YOsiz XTsiz YTsiz XTOsiz YTOsiz".split(), v), nc=u16(b, 34))
    nc = siz['nc']
    main_coding = coding(main, nc)
    # tile-parts in codestream order
    parts = {}
    order_seen = []
    while u16(d, p) == 0xFF90:
        isot, psot, tp, tn = u16(d, p + 4), u32(d, p + 6), d[p + 10], d[p + 11]
        hdr, q = markers(d, p + 12, p + psot)
        assert u16(d, q) == 0xFF93
        if isot not in parts: parts[isot] = []; order_seen.append(isot)
        parts[isot].append(dict(tp=tp, tn=tn, sot=p, hdr=hdr, body=(q + 2, p + psot)))
        p += psot
    assert u16(d, p) == 0xFFD9, "no EOC after the last tile-part"
    ntx = cdiv(siz['Xsiz'] - siz['XTOsiz'], siz['XTsiz'])
    tiles = []
    problems = 0
    for isot in order_seen:
        tps = parts[isot]
        cod, cc = coding(tps[0]['hdr'], nc, main_coding)
        tx, ty = isot % ntx, isot // ntx
        tx0 = max(siz['XTOsiz'] + tx * siz['XTsiz'], siz['XOsiz'])
        tx1 = min(siz['XTOsiz'] + (tx + 1) * siz['XTsiz'], siz['Xsiz'])
        ty0 = max(siz['YTOsiz'] + ty * siz['YTsiz'], siz['YOsiz'])
        ty1 = min(siz['YTOsiz'] + (ty + 1) * siz['YTsiz'], siz['Ysiz'])
        geo = tile_geometry(siz, cc, tx0, tx1, ty0, ty1)
        order = packet_order(cod['prog'], cod['layers'], cc, geo, tx0, tx1, ty0, ty1)
        spans = {}
        part, q = 0, tps[0]['body'][0]
        worst = (0, "")
        for (l, r, c, pr) in order:
            while q == tps[part]['body'][1] and part + 1 < len(tps):
                part += 1; q = tps[part]['body'][0]
            start = q
            if cod['scod'] & 2:
                assert u16(d, q) == 0xFF91, "no SOP at %d" % q
                q += 6
            bio = Bits(d, q)
            style = cc[c]['style']
            body = 0
            if bio.bit():
                for band in geo[c][r]['precs'][pr]:
                    for i, blk in enumerate(band['blocks']):
                        bx, by = i % band['w'], i // band['w']
                        inc = bio.bit() if blk.included else band['incl'].decode(bio, bx, by, l + 1)
                        if not inc: continue
                        if not blk.included:
                            blk.zbp = band['zbp'].value(bio, bx, by); blk.included = True
                        npass = numpasses(bio)
                        while bio.bit(): blk.lblock += 1
                        left, lens = npass, []
                        while left > 0:
                            if blk.segs and blk.segs[-1][0] < blk.segs[-1][1]:
                                take = min(blk.segs[-1][1] - blk.segs[-1][0], left); blk.segs[-1][0] += take
                            else:
                                mx = seg_max(style, blk.segs); take = min(mx, left); blk.segs.append([take, mx])
                            lens.append(bio.bits(blk.lblock + int(math.log2(take))))
                            left -= take
                        blk.passes += npass
                        body += sum(lens)
                        width = blk.lblock + int(math.log2(npass))
                        if width > worst[0]:
                            worst = (width, "t%d l%d r%d c%d p%s band %d block %d: %d new passes, Lblock %d"
                                     % (isot, l, r, c, pr, band['band'], i, npass, blk.lblock))
                        if verbose:
                            report("  t%d l%d r%d c%d p%s band %d block %d: zero planes %d, passes %d (+%d), Lblock %d, lengths %s"
                                   % (isot, l, r, c, pr, band['band'], i, blk.zbp, blk.passes, npass, blk.lblock, lens))
            bio.align()
            q = bio.p
            if cod['scod'] & 4:
                assert u16(d, q) == 0xFF92, "no EPH at %d" % q
                q += 2
            q += body
            if q > tps[part]['body'][1]:
                report("tile %d: packet l%d r%d c%d p%s ends at %d, past its tile-part end %d"
                       % (isot, l, r, c, pr, q, tps[part]['body'][1]))
                return None
            spans[(l, r, c, pr)] = (start, q)
        ok = part == len(tps) - 1 and q == tps[part]['body'][1]
        problems += not ok
        report("tile %d: %d tile-parts, %d packets, %s; widest length field %d bits (%s)"
               % (isot, len(tps), len(order), "every tile-part filled exactly" if ok else
                  "packets end at %d in tile-part %d of %d ending at %d" % (q, part, len(tps), tps[part]['body'][1]),
                  worst[0], worst[1]))
        tiles.append(dict(isot=isot, parts=tps, order=order, spans=spans, cod=cod, cc=cc))
    return dict(data=d, main_end=tiles and tiles[0]['parts'][0]['sot'], tiles=tiles, problems=problems)

def twin(info, prog):
    # The same packets in progression order prog, one tile-part a tile
    d = info['data']
    out = bytearray(d[:info['main_end']])
    key = {0: lambda k: (k[0], k[1], k[2], k[3][1], k[3][0]),
           1: lambda k: (k[1], k[0], k[2], k[3][1], k[3][0])}[prog]
    # main COD progression byte
    p = 2
    while u16(out, p) != 0xFF52: p += 2 + u16(out, p + 2)
    out[p + 5] = prog
    for t in info['tiles']:
        hdr = bytearray()
        for m, pos, b in t['parts'][0]['hdr']:
            seg = bytearray(d[pos:pos + 2 + len(b) + 2])
            if m == 0xFF52: seg[5] = prog
            hdr += seg
        packets = bytearray()
        sop = 0
        for k in sorted(t['spans'], key=key):
            s, e = t['spans'][k]
            pk = bytearray(d[s:e])
            if t['cod']['scod'] & 2:
                pk[4], pk[5] = (sop >> 8) & 255, sop & 255; sop = (sop + 1) & 0xFFFF
            packets += pk
        psot = 12 + len(hdr) + 2 + len(packets)
        out += bytes([0xFF, 0x90, 0, 10, t['isot'] >> 8, t['isot'] & 255,
                      psot >> 24, (psot >> 16) & 255, (psot >> 8) & 255, psot & 255, 0, 1])
        out += hdr + b'\xff\x93' + packets
    out += b'\xff\xd9'
    return out

if __name__ == "__main__":
    ap = argparse.ArgumentParser()
    ap.add_argument("stream")
    ap.add_argument("--verbose", action="store_true")
    ap.add_argument("--twin", help="write the packets in LRCP (or --prog) order to this file")
    ap.add_argument("--prog", type=int, default=0, choices=(0, 1))
    opts = ap.parse_args()
    info = walk(opts.stream, verbose=opts.verbose)
    if info is None or info['problems']:
        sys.exit(1)
    if opts.twin:
        open(opts.twin, 'wb').write(twin(info, opts.prog))
