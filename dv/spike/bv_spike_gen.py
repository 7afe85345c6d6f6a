# Seeded RVV kernel generator for the Spike trace flow
import random
import struct

CLASSES = ("alu", "mul", "div", "fixp", "mask", "perm", "red", "mem", "smem", "imem", "seg", "ff", "fp", "fred", "csr")
LMULS = ("mf8", "mf4", "mf2", "m1", "m2", "m4", "m8")
LMUL_VAL = dict(zip(LMULS, (1 / 8, 1 / 4, 1 / 2, 1, 2, 4, 8)))
SRC_BYTES = 8192
DST_BYTES = 8192
VLENB = 64
VXRM = ("__RISCV_VXRM_RNU", "__RISCV_VXRM_RNE", "__RISCV_VXRM_RDN", "__RISCV_VXRM_ROD")
FRM = ("__RISCV_FRM_RNE", "__RISCV_FRM_RTZ", "__RISCV_FRM_RDN", "__RISCV_FRM_RUP", "__RISCV_FRM_RMM")

# name, template, kind of a, kind of b
OPS = {
    "alu": [("vadd", "bin", "i", "i"), ("vsub", "bin", "u", "u"), ("vrsub", "binx", "i", "i"),
            ("vand", "bin", "u", "u"), ("vor", "bin", "i", "i"), ("vxor", "bin", "u", "u"),
            ("vsll", "bin", "u", "s"), ("vsrl", "bin", "u", "s"), ("vsra", "bin", "i", "s"),
            ("vminu", "bin", "u", "u"), ("vmin", "bin", "i", "i"), ("vmaxu", "bin", "u", "u"),
            ("vmax", "bin", "i", "i"), ("vmseq", "cmp", "i", "i"), ("vmsne", "cmp", "u", "u"),
            ("vmsltu", "cmp", "u", "u"), ("vmslt", "cmp", "i", "i"), ("vmsleu", "cmp", "u", "u"),
            ("vmsle", "cmp", "i", "i"), ("vmsgtu", "cmpx", "u", "u"), ("vmsgt", "cmpx", "i", "i"),
            ("vmerge", "merge", "i", "i"), ("vadc", "carry", "u", "u"), ("vsbc", "carry", "i", "i"),
            ("vmadc", "mcarry", "u", "u"), ("vmsbc", "mcarry", "i", "i"),
            ("vzext", "ext", "u", "u"), ("vsext", "ext", "i", "i"),
            ("vwaddu", "wbin", "u", "u"), ("vwadd", "wbin", "i", "i"), ("vwsubu", "wbin", "u", "u"),
            ("vwsub", "wbin", "i", "i"), ("vnsrl", "nar", "u", "s"), ("vnsra", "nar", "i", "s")],
    "mul": [("vmul", "bin", "i", "i"), ("vmulh", "bin", "i", "i"), ("vmulhu", "bin", "u", "u"),
            ("vmulhsu", "bin", "i", "u"), ("vmacc", "ter", "i", "i"), ("vnmsac", "ter", "u", "u"),
            ("vmadd", "ter", "i", "i"), ("vnmsub", "ter", "i", "i"), ("vwmul", "wbin", "i", "i"),
            ("vwmulu", "wbin", "u", "u"), ("vwmulsu", "wbin", "i", "u"), ("vwmacc", "wter", "i", "i"),
            ("vwmaccu", "wter", "u", "u"), ("div9", "div9", "i", "i")],
    "div": [("vdivu", "bin", "u", "u"), ("vdiv", "bin", "i", "i"), ("vremu", "bin", "u", "u"),
            ("vrem", "bin", "i", "i")],
    "fixp": [("vsmul", "xbin", "i", "i"), ("vssra", "xbin", "i", "s"), ("vssrl", "xbin", "u", "s"),
             ("vaadd", "xbin", "i", "i"), ("vaaddu", "xbin", "u", "u"), ("vasub", "xbin", "i", "i"),
             ("vasubu", "xbin", "u", "u"), ("vsadd", "sbin", "i", "i"), ("vsaddu", "sbin", "u", "u"),
             ("vssub", "sbin", "i", "i"), ("vssubu", "sbin", "u", "u"), ("vnclip", "xnar", "i", "s"),
             ("vnclipu", "xnar", "u", "s")],
    "mask": [("vmand", "mlog", "", ""), ("vmnand", "mlog", "", ""), ("vmandn", "mlog", "", ""),
             ("vmxor", "mlog", "", ""), ("vmor", "mlog", "", ""), ("vmnor", "mlog", "", ""),
             ("vmorn", "mlog", "", ""), ("vmxnor", "mlog", "", ""), ("vcpop", "mscal", "", ""),
             ("vfirst", "mscal", "", ""), ("vmsbf", "mset", "", ""), ("vmsif", "mset", "", ""),
             ("vmsof", "mset", "", ""), ("viota", "iota", "u", ""), ("vid", "vid", "u", "")],
    "perm": [("vslideup", "slide", "i", ""), ("vslidedown", "slide", "u", ""),
             ("vslide1up", "slide1", "i", "i"), ("vslide1down", "slide1", "u", "u"),
             ("vmv_x_s", "mvxs", "i", ""), ("vmv_s_x", "mvsx", "u", "u"), ("vrgather", "gather", "u", ""),
             ("vrgatherei16", "gather16", "i", ""), ("vcompress", "compress", "u", "")],
    "red": [("vredsum", "red", "i", ""), ("vredand", "red", "u", ""), ("vredor", "red", "u", ""),
            ("vredxor", "red", "u", ""), ("vredminu", "red", "u", ""), ("vredmin", "red", "i", ""),
            ("vredmaxu", "red", "u", ""), ("vredmax", "red", "i", ""), ("vwredsumu", "wred", "u", ""),
            ("vwredsum", "wred", "i", "")],
    "mem": [("vle", "ldst", "u", ""), ("vle", "ldst", "i", ""), ("vlm", "ldsm", "", "")],
    "smem": [("vlse", "strided", "u", ""), ("vlse", "strided", "i", "")],
    "imem": [("vluxei", "indexed", "u", ""), ("vloxei", "indexed", "i", "")],
    "seg": [("vlseg", "seg", "u", ""), ("vlseg", "seg", "i", "")],
    "ff": [("vleff", "fof", "u", ""), ("vleff", "fof", "i", "")],
    "fp": [("vfadd", "fbin", "f", "f"), ("vfsub", "fbin", "f", "f"), ("vfmul", "fbin", "f", "f"),
           ("vfdiv", "fbin", "f", "f"), ("vfmin", "fbin0", "f", "f"), ("vfmax", "fbin0", "f", "f"),
           ("vfsgnj", "fbin0", "f", "f"), ("vfsgnjx", "fbin0", "f", "f"), ("vfmacc", "fter", "f", "f"),
           ("vfnmsub", "fter", "f", "f"), ("vfsqrt", "fun", "f", ""), ("vfrec7", "fun", "f", ""),
           ("vfrsqrt7", "fun0", "f", ""), ("vmflt", "fcmp", "f", "f"), ("vmfeq", "fcmp", "f", "f"),
           ("vmfle", "fcmp", "f", "f"), ("vfclass", "fclass", "f", ""), ("vfcvt_x_f", "fcvt", "f", ""),
           ("vfmv_f_s", "fmvfs", "f", ""), ("vfwcvt_f_x", "fwcvt16", "i", ""),
           ("vfwcvt_f_xu", "fwcvt16", "u", ""), ("vfncvt_x_f", "fncvt16", "i", ""),
           ("vfncvt_xu_f", "fncvt16", "u", ""), ("vfncvt_rtz_x_f", "fncvt16", "i", ""),
           ("vfncvt_rtz_xu_f", "fncvt16", "u", "")],
    "csr": [("vstart", "vstart", "", ""), ("forms", "forms", "", ""), ("vsetvl", "vsetvl", "", "")],
    "fred": [("vfredusum", "fred", "f", ""), ("vfredosum", "fred", "f", ""), ("vfredmax", "fred0", "f", ""),
             ("vfwredusum", "fwred", "f", "")],
}


TYPE_NAMES = {"i": "int", "u": "uint", "f": "float"}


def sfx(kind, sew, lmul):
    return f"{kind}{sew}{lmul}"


def vtype(kind, sew, lmul):
    return f"v{TYPE_NAMES[kind]}{sew}{lmul}_t"


def ctype(kind, sew):
    if kind == "f":
        return "float" if sew == 32 else "double"
    return f"{'u' if kind in 'us' else ''}int{sew}_t"


def step(lmul, count):
    index = LMULS.index(lmul) + count
    return LMULS[index] if 0 <= index < len(LMULS) else None


def legal(sew, lmul):
    return lmul is not None and sew in (8, 16, 32, 64) and LMUL_VAL[lmul] * 64 >= sew


class Block:
    def __init__(self, rng, sew, lmul):
        self.rng = rng
        self.sew = sew
        self.lmul = lmul
        self.lines = []
        self.names = 0

    def name(self):
        self.names += 1
        return f"t{self.names}"

    def ratio(self):
        return int(self.sew / LMUL_VAL[self.lmul])

    def emit(self, line):
        self.lines.append(line)

    # operands
    def load(self, kind, sew=None, lmul=None, offset=None):
        sew = sew or self.sew
        lmul = lmul or self.lmul
        kind = "u" if kind == "s" else kind
        name = self.name()
        if kind == "f":
            base = 0 if sew == 32 else 2048
            offset = base + (self.rng.randrange(0, 1536, sew // 8) if offset is None else offset)
            array = "fsrc"
        else:
            offset = self.rng.randrange(0, SRC_BYTES - 512, sew // 8) if offset is None else offset
            array = "src"
        self.emit(f"{vtype(kind, sew, lmul)} {name} = __riscv_vle{sew}_v_{sfx(kind, sew, lmul)}"
                  f"((const {ctype(kind, sew)} *)({array} + {offset}), vl);")
        return name

    def scalar(self, kind, sew=None):
        """A scalar from memory, passed through a register so gcc keeps the .vx/.vf form
        instead of turning it into a zero-stride vlse."""
        sew = sew or self.sew
        if kind == "s":
            return f"(size_t)src[{self.rng.randrange(SRC_BYTES)}]"
        if kind == "f":
            base = 0 if sew == 32 else 2048
            value = f"((const {ctype('f', sew)} *)(fsrc + {base}))[{self.rng.randrange(2048 * 8 // sew)}]"
            return f'({{ {ctype("f", sew)} s = {value}; __asm__("" : "+f"(s)); s; }})'
        value = f"((const {ctype(kind, sew)} *)src)[{self.rng.randrange(SRC_BYTES * 8 // sew)}]"
        return f'({{ {ctype(kind, sew)} s = {value}; __asm__("" : "+r"(s)); s; }})'

    def mask(self):
        name = self.name()
        self.emit(f"vbool{self.ratio()}_t {name} = __riscv_vlm_v_b{self.ratio()}(src + {self.rng.randrange(SRC_BYTES - 64)}, vl);")
        return name

    # results
    def dst(self, align):
        return f"dst + {self.rng.randrange(0, DST_BYTES - 512, align)}"

    def store(self, value, kind, sew=None, lmul=None, vl="vl"):
        sew = sew or self.sew
        lmul = lmul or self.lmul
        self.emit(f"__riscv_vse{sew}_v_{sfx(kind, sew, lmul)}(({ctype(kind, sew)} *)({self.dst(sew // 8)}), {value}, {vl});")

    def store_mask(self, value):
        self.emit(f"__riscv_vsm_v_b{self.ratio()}({self.dst(1)}, {value}, vl);")

    def store_scalar(self, value, ctype_name="uint64_t"):
        self.emit(f"*(volatile {ctype_name} *)({self.dst(8)}) = {value};")

    def op(self, kind, call, args, sew=None, lmul=None, masked=True):
        """One operation, masked with an undisturbed old value about one time in three."""
        sew = sew or self.sew
        lmul = lmul or self.lmul
        name = self.name()
        if masked and self.rng.random() < 0.33:
            mask = self.mask()
            old = self.load(kind, sew, lmul)
            self.emit(f"{vtype(kind, sew, lmul)} {name} = {call}_mu({mask}, {old}, {args}, vl);")
        else:
            self.emit(f"{vtype(kind, sew, lmul)} {name} = {call}({args}, vl);")
        return name


def form(b, kb, sew=None):
    """Second operand: a vector (vv) or a scalar (vx) half the time."""
    if b.rng.random() < 0.5:
        return "vv", b.load(kb, sew)
    return "vx", b.scalar(kb, sew)


def gen_int(b, op, tmpl, ka, kb):
    T = sfx(ka, b.sew, b.lmul)
    wide = step(b.lmul, 1)
    if tmpl in ("bin", "binx", "xbin", "sbin"):
        a = b.load(ka)
        kind, rhs = ("vx", b.scalar(kb)) if tmpl == "binx" else form(b, kb)
        if tmpl == "xbin":
            rhs += f", {b.rng.choice(VXRM)}"
        b.store(b.op(ka, f"__riscv_{op}_{kind}_{T}", f"{a}, {rhs}"), ka)
    elif tmpl in ("cmp", "cmpx"):
        a = b.load(ka)
        kind, rhs = ("vx", b.scalar(kb)) if tmpl == "cmpx" else form(b, kb)
        name = b.name()
        b.emit(f"vbool{b.ratio()}_t {name} = __riscv_{op}_{kind}_{T}_b{b.ratio()}({a}, {rhs}, vl);")
        b.store_mask(name)
    elif tmpl in ("merge", "carry", "mcarry"):
        a = b.load(ka)
        kind, rhs = form(b, kb)
        mask = b.mask()
        name = b.name()
        if tmpl == "mcarry":
            b.emit(f"vbool{b.ratio()}_t {name} = __riscv_{op}_{kind}m_{T}_b{b.ratio()}({a}, {rhs}, {mask}, vl);")
            b.store_mask(name)
        else:
            b.emit(f"{vtype(ka, b.sew, b.lmul)} {name} = __riscv_{op}_{kind}m_{T}({a}, {rhs}, {mask}, vl);")
            b.store(name, ka)
    elif tmpl == "ext":
        factors = [f for f in (2, 4, 8) if legal(b.sew // f, step(b.lmul, -f.bit_length() + 1))]
        if not factors:
            return False
        factor = b.rng.choice(factors)
        a = b.load(ka, b.sew // factor, step(b.lmul, -factor.bit_length() + 1))
        b.store(b.op(ka, f"__riscv_{op}_vf{factor}_{T}", a), ka)
    elif tmpl in ("wbin", "wter"):
        if b.sew == 64 or not legal(2 * b.sew, wide):
            return False
        W = sfx(ka, 2 * b.sew, wide)
        a = b.load(ka)
        kind, rhs = form(b, kb)
        if tmpl == "wter":
            acc = b.load(ka, 2 * b.sew, wide)
            name = b.name()
            b.emit(f"{vtype(ka, 2 * b.sew, wide)} {name} = __riscv_{op}_{kind}_{W}({acc}, {rhs}, {b.load(kb)}, vl);")
        elif op in ("vwadd", "vwsub", "vwaddu", "vwsubu") and b.rng.random() < 0.5:
            name = b.op(ka, f"__riscv_{op}_w{kind[1]}_{W}", f"{b.load(ka, 2 * b.sew, wide)}, {rhs}", 2 * b.sew, wide)
        else:
            name = b.op(ka, f"__riscv_{op}_{kind}_{W}", f"{a}, {rhs}", 2 * b.sew, wide)
        b.store(name, ka, 2 * b.sew, wide)
    elif tmpl in ("nar", "xnar"):
        if b.sew == 64 or not legal(2 * b.sew, wide):
            return False
        a = b.load(ka, 2 * b.sew, wide)
        kind, rhs = form(b, kb)
        if tmpl == "xnar":
            rhs += f", {b.rng.choice(VXRM)}"
        b.store(b.op(ka, f"__riscv_{op}_w{kind[1]}_{T}", f"{a}, {rhs}"), ka)
    elif tmpl == "ter":
        acc = b.load(ka)
        kind, rhs = form(b, kb)
        name = b.name()
        b.emit(f"{vtype(ka, b.sew, b.lmul)} {name} = __riscv_{op}_{kind}_{T}({acc}, {rhs}, {b.load(kb)}, vl);")
        b.store(name, ka)
    elif tmpl == "div9":
        # divide by 9: high product with 0x38e38e39, shift right 1, add 1 when negative
        if b.sew != 32:
            return False
        U = sfx("u", 32, b.lmul)
        a = b.load("i")
        b.emit(f"{vtype('i', 32, b.lmul)} h = __riscv_vmulh_vx_{T}({a}, 0x38e38e39, vl);")
        b.emit(f"{vtype('i', 32, b.lmul)} q = __riscv_vsra_vx_{T}(h, 1, vl);")
        b.emit(f"{vtype('u', 32, b.lmul)} s = __riscv_vsrl_vx_{U}(__riscv_vreinterpret_v_{T}_{U}(q), 31, vl);")
        b.store(f"__riscv_vadd_vv_{T}(q, __riscv_vreinterpret_v_{U}_{T}(s), vl)", "i")
    else:
        return False
    return True


def gen_other(b, op, tmpl, ka, kb):
    T = sfx(ka, b.sew, b.lmul) if ka else ""
    R = b.ratio()
    if tmpl == "mlog":
        name = b.name()
        b.emit(f"vbool{R}_t {name} = __riscv_{op}_mm_b{R}({b.mask()}, {b.mask()}, vl);")
        b.store_mask(name)
    elif tmpl == "mscal":
        src = b.mask()
        call = f"__riscv_{op}_m_b{R}"
        arg = f"{b.mask()}, {src}" if b.rng.random() < 0.33 else src
        b.store_scalar(f"{call}{'_m' if ',' in arg else ''}({arg}, vl)")
    elif tmpl == "mset":
        name = b.name()
        b.emit(f"vbool{R}_t {name} = __riscv_{op}_m_b{R}({b.mask()}, vl);")
        b.store_mask(name)
    elif tmpl == "iota":
        b.store(b.op("u", f"__riscv_viota_m_{T}", b.mask()), "u")
    elif tmpl == "vid":
        name = b.name()
        b.emit(f"{vtype('u', b.sew, b.lmul)} {name} = __riscv_vid_v_{T}(vl);")
        b.store(name, "u")
    elif tmpl == "slide":
        a = b.load(ka)
        amount = f"(size_t){b.rng.randrange(0, 512 // b.ratio() + 4)}"
        if op == "vslideup":
            name = b.name()
            b.emit(f"{vtype(ka, b.sew, b.lmul)} {name} = __riscv_{op}_vx_{T}({b.load(ka)}, {a}, {amount}, vl);")
        else:
            name = b.op(ka, f"__riscv_{op}_vx_{T}", f"{a}, {amount}")
        b.store(name, ka)
    elif tmpl == "slide1":
        b.store(b.op(ka, f"__riscv_{op}_vx_{T}", f"{b.load(ka)}, {b.scalar(kb)}"), ka)
    elif tmpl == "mvxs":
        b.store_scalar(f"__riscv_vmv_x_s_{T}_{ka}{b.sew}({b.load(ka)})", ctype(ka, b.sew))
    elif tmpl == "mvsx":
        name = b.name()
        b.emit(f"{vtype(ka, b.sew, b.lmul)} {name} = __riscv_vmv_s_x_{T}_tu({b.load(ka)}, {b.scalar(kb)}, vl);")
        b.store(name, ka)
    elif tmpl in ("gather", "gather16"):
        a = b.load(ka)
        vlmax = int(512 / b.ratio())
        isew, ilmul = (16, step(b.lmul, (16 // b.sew).bit_length() - 1 if b.sew <= 16 else -((b.sew // 16).bit_length() - 1))) \
            if tmpl == "gather16" else (b.sew, b.lmul)
        if not legal(isew, ilmul) or (tmpl == "gather" and b.rng.random() < 0.3):
            if tmpl == "gather16":
                return False
            b.store(b.op(ka, f"__riscv_vrgather_vx_{T}", f"{a}, (size_t)src[{b.rng.randrange(SRC_BYTES)}] % {vlmax + 4}"), ka)
            return True
        U = sfx("u", isew, ilmul)
        index = b.name()
        b.emit(f"{vtype('u', isew, ilmul)} {index} = __riscv_vand_vx_{U}({b.load('u', isew, ilmul)}, {min(2 * vlmax, 1 << isew) - 1}, vl);")
        b.store(b.op(ka, f"__riscv_{'vrgatherei16' if tmpl == 'gather16' else 'vrgather'}_vv_{T}", f"{a}, {index}"), ka)
    elif tmpl == "compress":
        name = b.name()
        b.emit(f"{vtype(ka, b.sew, b.lmul)} {name} = __riscv_vcompress_vm_{T}_tu({b.load(ka)}, {b.load(ka)}, {b.mask()}, vl);")
        b.store(name, ka)
    elif tmpl in ("red", "wred"):
        sew = 2 * b.sew if tmpl == "wred" else b.sew
        if sew > 64:
            return False
        S = sfx(ka, sew, "m1")
        init = b.name()
        b.emit(f"{vtype(ka, sew, 'm1')} {init} = __riscv_vmv_s_x_{S}({b.scalar(ka, sew)}, 1);")
        name = b.name()
        masked = b.rng.random() < 0.3
        args = f"{b.mask()}, {b.load(ka)}, {init}" if masked else f"{b.load(ka)}, {init}"
        b.emit(f"{vtype(ka, sew, 'm1')} {name} = __riscv_{op}_vs_{T}_{S}{'_m' if masked else ''}({args}, vl);")
        b.store(name, ka, sew, "m1", "1")
    else:
        return gen_mem(b, op, tmpl, ka, kb)
    return True


def gen_mem(b, op, tmpl, ka, kb):
    T = sfx(ka, b.sew, b.lmul) if ka else ""
    C = ctype(ka, b.sew) if ka else ""
    V = vtype(ka, b.sew, b.lmul) if ka else ""
    group = int(64 * max(LMUL_VAL[b.lmul], 1))
    if tmpl == "ldst":
        if b.rng.random() < 0.5:
            b.store(b.op(ka, f"__riscv_vle{b.sew}_v_{T}", f"(const {C} *)(src + {b.rng.randrange(0, SRC_BYTES - 512, b.sew // 8)})"), ka)
        else:
            a = b.load(ka)
            b.emit(f"__riscv_vse{b.sew}_v_{T}_m({b.mask()}, ({C} *)({b.dst(b.sew // 8)}), {a}, vl);")
    elif tmpl == "ldsm":
        name = b.name()
        b.emit(f"vbool{b.ratio()}_t {name} = __riscv_vlm_v_b{b.ratio()}(src + {b.rng.randrange(SRC_BYTES - 64)}, vl);")
        b.store_mask(name)
    elif tmpl == "strided":
        limit = 2048 // group
        stride = b.rng.randint(-limit, limit) * b.sew // 8
        base = 4096 + b.rng.randrange(0, 1024, b.sew // 8)
        a = b.op(ka, f"__riscv_vlse{b.sew}_v_{T}", f"(const {C} *)(src + {base}), {stride}")
        b.emit(f"__riscv_vsse{b.sew}_v_{T}(({C} *)(dst + {4096 + b.rng.randrange(0, 1024, b.sew // 8)}), "
               f"{b.rng.randint(-limit, limit) * b.sew // 8}, {a}, vl);")
    elif tmpl == "indexed":
        U = sfx("u", b.sew, b.lmul)
        index = b.name()
        span = min(1 << b.sew, 1024) - 1
        b.emit(f"{vtype('u', b.sew, b.lmul)} {index} = __riscv_vand_vx_{U}({b.load('u')}, {span & ~(b.sew // 8 - 1)}, vl);")
        a = b.op(ka, f"__riscv_{op}{b.sew}_v_{T}", f"(const {C} *)(src + {b.rng.randrange(0, SRC_BYTES - 1024, b.sew // 8)}), {index}")
        store = b.rng.choice(("vsuxei", "vsoxei"))
        b.emit(f"__riscv_{store}{b.sew}_v_{T}(({C} *)(dst + {b.rng.randrange(0, DST_BYTES - 1024, b.sew // 8)}), {index}, {a}, vl);")
    elif tmpl == "seg":
        fields = b.rng.choice([n for n in (2, 3, 4) if n * max(LMUL_VAL[b.lmul], 1) <= 8] or [0])
        if not fields:
            return False
        X = f"{T}x{fields}"
        name = b.name()
        b.emit(f"v{TYPE_NAMES[ka]}{b.sew}{b.lmul}x{fields}_t {name} = __riscv_vlseg{fields}e{b.sew}_v_{X}"
               f"((const {C} *)(src + {b.rng.randrange(0, SRC_BYTES - 2048, b.sew // 8)}), vl);")
        b.store(f"__riscv_vget_v_{X}_{T}({name}, {b.rng.randrange(fields)})", ka)
        b.emit(f"__riscv_vsseg{fields}e{b.sew}_v_{X}(({C} *)({b.dst(b.sew // 8)}), {name}, vl);")
    elif tmpl == "fof":
        name = b.name()
        b.emit("size_t new_vl;")
        b.emit(f"{V} {name} = __riscv_vle{b.sew}ff_v_{T}((const {C} *)(src + "
               f"{b.rng.randrange(0, SRC_BYTES - 512, b.sew // 8)}), &new_vl, vl);")
        b.store(name, ka, vl="new_vl")
    else:
        return gen_fp(b, op, tmpl, ka, kb)
    return True


def gen_fp(b, op, tmpl, ka, kb):
    if tmpl in ("fwcvt16", "fncvt16"):
        return gen_cvt16(b, op, tmpl, ka)
    if b.sew < 32:
        return False
    T = sfx("f", b.sew, b.lmul)
    rm = b.rng.random() < 0.3 and not tmpl.endswith("0")
    extra = f", {b.rng.choice(FRM)}" if rm else ""
    suffix = "_rm" if rm else ""
    if tmpl in ("fbin", "fbin0"):
        a = b.load("f")
        kind, rhs = form(b, "f")
        kind = kind.replace("x", "f")
        b.store(b.op("f", f"__riscv_{op}_{kind}_{T}{suffix}", f"{a}, {rhs}{extra}", masked=not rm), "f")
    elif tmpl == "fter":
        acc = b.load("f")
        kind, rhs = form(b, "f")
        name = b.name()
        b.emit(f"{vtype('f', b.sew, b.lmul)} {name} = __riscv_{op}_{kind.replace('x', 'f')}_{T}{suffix}({acc}, {rhs}, {b.load('f')}{extra}, vl);")
        b.store(name, "f")
    elif tmpl in ("fun", "fun0"):
        b.store(b.op("f", f"__riscv_{op}_v_{T}{suffix}", f"{b.load('f')}{extra}", masked=not rm), "f")
    elif tmpl == "fcmp":
        kind, rhs = form(b, "f")
        name = b.name()
        b.emit(f"vbool{b.ratio()}_t {name} = __riscv_{op}_{kind.replace('x', 'f')}_{T}_b{b.ratio()}({b.load('f')}, {rhs}, vl);")
        b.store_mask(name)
    elif tmpl == "fclass":
        b.store(b.op("u", f"__riscv_vfclass_v_{sfx('u', b.sew, b.lmul)}", b.load("f")), "u")
    elif tmpl == "fcvt":
        b.store(b.op("i", f"__riscv_vfcvt_x_f_v_{sfx('i', b.sew, b.lmul)}{suffix}", f"{b.load('f')}{extra}", masked=not rm), "i")
    elif tmpl == "fmvfs":
        b.store_scalar(f"__riscv_vfmv_f_s_{T}_f{b.sew}({b.load('f')})", ctype("f", b.sew))
    elif tmpl in ("fred", "fred0", "fwred"):
        sew = 2 * b.sew if tmpl == "fwred" else b.sew
        if sew > 64:
            return False
        S = sfx("f", sew, "m1")
        init = b.name()
        b.emit(f"{vtype('f', sew, 'm1')} {init} = __riscv_vfmv_s_f_{S}({b.scalar('f', sew)}, 1);")
        offset = 0 if b.sew == 32 and op == "vfredusum" and b.rng.random() < 0.3 else None
        if offset == 0:
            b.emit("vl = __riscv_vsetvl_e32m1(4);")
        name = b.name()
        b.emit(f"{vtype('f', sew, 'm1')} {name} = __riscv_{op}_vs_{T}_{S}{suffix}({b.load('f', offset=offset)}, {init}{extra}, vl);")
        b.store(name, "f", sew, "m1", "1")
        if op in ("vfredusum", "vfwredusum"):
            # clear the tree-order result so no later instruction reads Spike's element-order value
            b.emit(f'__asm__ volatile("csrr t1, vl\\n\\tcsrr t2, vtype\\n\\tvsetivli zero, 1, e64, m1, tu, mu\\n\\t"'
                   f' "vmv.s.x %0, zero\\n\\tvsetvl zero, t1, t2" : "+vr"({name}) :: "t1", "t2");')
    else:
        return False
    return True


def gen_cvt16(b, op, tmpl, ka):
    """int16 to binary32 and back, the FP instructions of SEW 16 without Zvfh."""
    wide = step(b.lmul, 1)
    if b.sew != 16 or not legal(32, wide):
        return False
    if tmpl == "fwcvt16":
        b.store(b.op("f", f"__riscv_{op}_v_{sfx('f', 32, wide)}", b.load(ka), 32, wide), "f", 32, wide)
        return True
    rm = "rtz" not in op and b.rng.random() < 0.5
    extra = f", {b.rng.choice(FRM)}" if rm else ""
    call = f"__riscv_{op}_w_{sfx(ka, 16, b.lmul)}{'_rm' if rm else ''}"
    b.store(b.op(ka, call, f"{b.load('f', 32, wide)}{extra}", masked=not rm), ka)
    return True


def gen_csr(b, op, tmpl, ka, kb):
    # each asm block saves and restores vl and vtype, so the compiler's view of them holds
    rng = b.rng
    if tmpl == "vstart":
        # Spike takes a nonzero vstart on memory instructions only
        sew = b.sew
        store = f"vse{sew}.v v24, (%[d])"
        body = rng.choice((f"vle{sew}.v v24, (%[b])\\n\\t{store}", store))
        offsets = [rng.randrange(0, SRC_BYTES - 64, sew // 8) for _ in range(2)]
        b.emit(f'__asm__ volatile("csrr t1, vl\\n\\tcsrr t2, vtype\\n\\t" '
               f'"vsetvli t0, %[n], e{sew}, m1, ta, mu\\n\\tvle{sew}.v v24, (%[a])\\n\\t" '
               f'"csrwi vstart, {rng.randrange(32)}\\n\\t{body}\\n\\tvsetvl zero, t1, t2" '
               f':: [n] "r"((size_t){rng.randint(1, 512 // sew)}), [a] "r"(src + {offsets[0]}), '
               f'[b] "r"(src + {offsets[1]}), [d] "r"({b.dst(sew // 8)}) : "t0", "t1", "t2", "v24", "memory");')
        return True
    names = [b.name() for _ in range(6)]
    b.emit(f"unsigned long {', '.join(names)};")
    outputs = ", ".join(f'[o{i}] "=&r"({n})' for i, n in enumerate(names))
    if tmpl == "forms":
        b.emit(f'__asm__ volatile("csrw vxrm, %[r]\\n\\tcsrr %[o0], vcsr\\n\\tcsrwi vcsr, {rng.randrange(32)}\\n\\t" '
               f'  "csrsi vxsat, 1\\n\\tcsrr %[o1], vxsat\\n\\tcsrci vxsat, 1\\n\\tcsrrw %[o2], vxrm, %[s]\\n\\t" '
               f'  "csrrs %[o3], vcsr, zero\\n\\tcsrr %[o4], vlenb\\n\\tcsrr %[o5], vstart" '
               f'  : {outputs} : [r] "r"((unsigned long)src[{rng.randrange(SRC_BYTES)}]), '
               f'[s] "r"((unsigned long)src[{rng.randrange(SRC_BYTES)}]) : "memory");')
    else:
        vsew, vlmul = rng.randrange(8), rng.randrange(8)
        value = rng.choice((vsew << 3 | vlmul, rng.getrandbits(8), rng.getrandbits(8) | 1 << rng.randrange(8, 64)))
        avl = "zero" if rng.random() < 0.2 else "%[n]"
        b.emit(f'__asm__ volatile("csrr t1, vl\\n\\tcsrr t2, vtype\\n\\tvsetvl %[o0], {avl}, %[t]\\n\\t" '
               f'  "csrr %[o1], vtype\\n\\tcsrr %[o2], vl\\n\\tvsetvl zero, t1, t2" '
               f'  : {outputs} : [n] "r"((size_t){rng.randrange(600)}), [t] "r"({value}ul) : "t1", "t2", "memory");')
        names = names[:3]
    for name in names:
        b.store_scalar(name)
    return True


def fp_values(rng, count, sew):
    """Bit patterns: small integers, moderate normals, and a few specials."""
    fmt, ifmt = ("<f", "<I") if sew == 32 else ("<d", "<Q")
    exp_bits, man_bits = (8, 23) if sew == 32 else (11, 52)
    specials = [0, 1 << (sew - 1), ((1 << exp_bits) - 1) << man_bits, ((1 << exp_bits) - 1) << man_bits | 1,
                ((1 << exp_bits) - 1) << man_bits | 1 << (man_bits - 1), 1, (1 << (sew - 1)) | 0x7]
    values = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.05:
            values.append(rng.choice(specials))
        elif pick < 0.35:
            values.append(struct.unpack(ifmt, struct.pack(fmt, rng.randint(-64, 64)))[0])
        else:
            values.append(struct.unpack(ifmt, struct.pack(fmt, rng.uniform(-1, 1) * 2.0 ** rng.randint(-30, 30)))[0])
    return b"".join(v.to_bytes(sew // 8, "little") for v in values)


def c_bytes(name, data, align=64):
    rows = [", ".join(f"0x{x:02x}" for x in data[i:i + 16]) for i in range(0, len(data), 16)]
    return f"uint8_t {name}[{len(data)}] __attribute__((aligned({align}))) = {{\n  " + ",\n  ".join(rows) + "\n};\n"


def generate(seed, classes, blocks=16):
    rng = random.Random(seed)
    src = bytes(rng.getrandbits(8) for _ in range(SRC_BYTES))
    tree = b"".join(x.to_bytes(4, "little") for x in (0x4B800000, 0x3F800000, 0x3F800000, 0xCB800000))
    fsrc = tree + fp_values(rng, 508, 32) + fp_values(rng, 256, 64)
    body = []
    while len(body) < blocks:
        cls = rng.choice(classes)
        op, tmpl, ka, kb = rng.choice(OPS[cls])
        if tmpl in ("fwcvt16", "fncvt16"):
            sew = 16
        else:
            sew = rng.choice((32, 64) if cls in ("fp", "fred") else (8, 16, 32, 64))
        lmul = rng.choice([m for m in LMULS if legal(sew, m)])
        b = Block(rng, sew, lmul)
        vlmax = int(512 * LMUL_VAL[lmul] / sew)
        avl = rng.choice((0, 1, vlmax, vlmax + 7, rng.randint(1, vlmax), rng.randint(1, vlmax)))
        fixp = cls == "fixp"
        if fixp:
            b.emit('__asm__ volatile("csrwi vxsat, 0" ::: "memory");')
        b.emit(f"size_t vl = __riscv_vsetvl_e{sew}{lmul}({avl});")
        generator = gen_int if cls in ("alu", "mul", "div", "fixp") else gen_csr if cls == "csr" else gen_other
        if not generator(b, op, tmpl, ka, kb):
            continue
        if fixp:
            b.emit('{ unsigned long sat; __asm__ volatile("csrr %0, vxsat" : "=r"(sat) :: "memory");')
            b.emit(f"  *(volatile unsigned long *)(dst + {rng.randrange(0, DST_BYTES, 8)}) = sat; }}")
        body.append(f"  /* {cls} {op} e{sew} {lmul} avl {avl} */\n  {{\n" + "".join(f"    {line}\n" for line in b.lines) + "  }\n")
    return ("#include <riscv_vector.h>\n#include <stdint.h>\n\n" + c_bytes("src", src) + c_bytes("fsrc", fsrc)
            + f"uint8_t dst[{DST_BYTES}] __attribute__((aligned(64)));\n\nint main(void)\n{{\n" + "\n".join(body)
            + "  return 0;\n}\n")
