# Tree-order reference for vfredusum and vfwredusum
import softfloatpy as sf

VLEN = 512
DLEN = 256

_ADD = {32: (sf.Float32, sf.f32_add), 64: (sf.Float64, sf.f64_add)}


def _fp(width, bits):
    return _ADD[width][0].from_bytes(bits.to_bytes(width // 8, "big"))


def _bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def identity(width, frm):
    # exact additive identity: -0.0, but +0.0 when rounding down
    return 0 if frm == 2 else 1 << (width - 1)


def widen(bits):
    return _bits(sf.f32_to_f64(_fp(32, bits)))


def tree_sum(elems, active, scalar, width, frm, order="tree"):
    """Sum active elems in the order of the architecture document, then add the scalar.

    Returns (bits, fflags).

    order="element" gives Spike's sequential sum, used to check the operands against its log.
    """
    sf.set_rounding_mode(sf.RoundingMode(frm))
    sf.set_exception_flags(0)
    add = _ADD[width][1]
    if order == "element":
        total = scalar
        for e, a in zip(elems, active):
            if a:
                total = _bits(add(_fp(width, total), _fp(width, e)))
        return total, int(sf.get_exception_flags())
    if not any(active):
        # no active element: vs1[0] is copied, no flags, no NaN canonicalization
        return scalar, 0
    ident = identity(width, frm)
    elems = [e if a else ident for e, a in zip(elems, active)]
    per_eg = DLEN // width
    elems += [ident] * (-len(elems) % per_eg)

    # element-wise accumulation of the EGs in EG order
    level = list(elems[:per_eg])
    for base in range(per_eg, len(elems), per_eg):
        level = [_bits(add(_fp(width, level[i]), _fp(width, elems[base + i])))
                 for i in range(per_eg)]

    # log-step fold: element i takes element i + half
    while len(level) > 1:
        half = len(level) // 2
        level = [_bits(add(_fp(width, level[i]), _fp(width, level[i + half])))
                 for i in range(half)]
    result = _bits(add(_fp(width, scalar), _fp(width, level[0])))
    return result, int(sf.get_exception_flags())


def reduce(vs2_bytes, vs1_bytes, mask_bytes, vm, sew, vl, frm, wide, order="tree"):
    """Element 0 of vd for vfredusum (wide=False) or vfwredusum (wide=True)."""
    step = sew // 8
    elems = [int.from_bytes(vs2_bytes[i * step:(i + 1) * step], "little") for i in range(vl)]
    active = [vm or (mask_bytes[i // 8] >> (i % 8)) & 1 for i in range(vl)]
    width = 2 * sew if wide else sew
    widen_flags = 0
    if wide:
        # an sNaN element raises NV when it is widened
        sf.set_exception_flags(0)
        elems = [widen(e) if a else e for e, a in zip(elems, active)]
        widen_flags = int(sf.get_exception_flags())
    scalar = int.from_bytes(vs1_bytes[:width // 8], "little")
    bits, flags = tree_sum(elems, active, scalar, width, frm, order)
    return bits, flags | widen_flags, width


if __name__ == "__main__":
    # 2^24, 1, 1, -2^24 at SEW 32: the tree gives 1, element order gives 0
    data = b"".join(x.to_bytes(4, "little") for x in (0x4B800000, 0x3F800000, 0x3F800000, 0xCB800000))
    results = [reduce(data, bytes(4), b"\xff", 1, 32, 4, 0, False)[0] == 0x3F800000,
               reduce(data, bytes(4), b"\xff", 1, 32, 4, 0, False, "element")[0] == 0]
    print(f"{sum(results)} passed, {len(results) - sum(results)} failed")
    raise SystemExit(0 if all(results) else 1)
