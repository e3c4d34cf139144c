"""Field layouts of the L2's ports and a page-table model that the tests check fills against."""

import hashlib

VPN_W = 52
PPN_W = 44
GPA_W = 50
ASID_W = 16
VMID_W = 14

REGIME_SATP, REGIME_VS = 2, 3
ACCESS_READ, ACCESS_WRITE, ACCESS_EXEC = 0, 1, 2
PRIV_S = 1
FAULT_NONE, FAULT_PAGE = 0, 1
FILL_INSTALL, FILL_FAULT, FILL_RETRY = 0, 1, 2
FENCE_SFENCE_VMA = 0

# Packed layouts, most significant field first, as declared in the package.
MISS = [("vpn", VPN_W), ("access", 2), ("regime", 3), ("priv", 2), ("asid", ASID_W),
        ("vmid", VMID_W)]
PERM = [("r", 1), ("w", 1), ("x", 1), ("u", 1), ("d", 1)]
ENTRY = [("vpn", VPN_W), ("regime", 3), ("asid", ASID_W), ("vmid", VMID_W), ("global_map", 1),
         ("level", 2), ("leaf_level", 2), ("ppn", PPN_W), ("s_perm", 5), ("g_perm", 5),
         ("pmp", 3)]
FAULT = [("tag", sum(w for _, w in MISS)), ("kind", 2), ("gpa", GPA_W), ("gpa_implicit", 1)]
FENCE = [("kind", 2), ("page_valid", 1), ("page", VPN_W), ("asid_valid", 1), ("asid", ASID_W),
         ("vmid_valid", 1), ("vmid", VMID_W)]


def width(layout):
    return sum(w for _, w in layout)


def pack(layout, fields):
    word = 0
    for name, bits in layout:
        value = fields.get(name, 0)
        assert 0 <= value < (1 << bits), (name, value)
        word = (word << bits) | value
    return word


def unpack(layout, word):
    fields = {}
    for name, bits in reversed(layout):
        fields[name] = word & ((1 << bits) - 1)
        word >>= bits
    return fields


def pack_perm(r=1, w=1, x=1, u=0, d=1):
    return pack(PERM, {"r": r, "w": w, "x": x, "u": u, "d": d})


def digest(*values):
    text = ",".join(str(v) for v in values).encode()
    return int.from_bytes(hashlib.sha256(text).digest()[:8], "little")


class PageTables:
    """Sv39-style leaves of one address space per regime, ASID and VMID.

    A translation unit is a 4 KiB page or a 2 MiB region. Every write gives a
    unit a new version, and so a new physical page, so a fill tells which
    version it was read from."""

    def __init__(self, superpages, split):
        self.superpages = set(superpages)  # 2 MiB regions mapped by one leaf
        self.split = set(split)  # of those, regions installed as 4 KiB pieces
        self.version = {}
        self.dirty = {}
        self.invalid = {}

    def unit(self, vpn):
        region = vpn >> 9
        return ("region", region) if region in self.superpages else ("page", vpn)

    def key(self, vpn, asid, vmid=0, regime=REGIME_SATP):
        return (self.unit(vpn), regime, asid, vmid)

    def key_of(self, miss):
        return self.key(miss["vpn"], miss["asid"], miss["vmid"], miss["regime"])

    def write(self, vpn, asid, rng, vmid=0, regime=REGIME_SATP):
        key = self.key(vpn, asid, vmid, regime)
        self.version[key] = self.version.get(key, 0) + 1
        self.dirty[key] = rng.random() < 0.7
        self.invalid[key] = rng.random() < 0.1

    def base(self, key, version):
        return digest("ppn", key, version) & ((1 << (PPN_W - 9)) - 1)

    def ppn(self, vpn, key, version):
        if key[0][0] == "region":
            return (self.base(key, version) << 9) | (vpn & 0x1FF)
        return self.base(key, version) << 9 | (digest("low", key) & 0x1FF)

    def walk(self, miss):
        """Fault kind and entry of a walk for `miss` that reads the tables now."""
        vpn = miss["vpn"]
        key = self.key_of(miss)
        version = self.version.get(key, 0)
        dirty = self.dirty.get(key, True)
        if self.invalid.get(key, False) or (miss["access"] == ACCESS_WRITE and not dirty):
            return FAULT_PAGE, None
        superpage = key[0][0] == "region"
        leaf_level = 1 if superpage else 0
        level = 0 if (superpage and (vpn >> 9) in self.split) else leaf_level
        entry_vpn = vpn & ~0x1FF if level else vpn
        entry = {"vpn": entry_vpn, "regime": miss["regime"], "asid": miss["asid"],
                 "vmid": miss["vmid"], "global_map": 0, "level": level, "leaf_level": leaf_level,
                 "ppn": self.ppn(vpn, key, version), "s_perm": pack_perm(d=int(dirty)),
                 "g_perm": pack_perm(u=1), "pmp": 7}
        return FAULT_NONE, entry

    def version_of(self, miss, ppn):
        """The version whose physical page `ppn` is for the page and context of `miss`, or None."""
        key = self.key_of(miss)
        for version in range(self.version.get(key, 0), -1, -1):
            if self.ppn(miss["vpn"], key, version) == ppn:
                return version
        return None

    def fence_keys(self, fence, keys):
        """The translation keys among `keys` that an SFENCE.VMA `fence` names."""
        if not fence["page_valid"] and not fence["asid_valid"]:
            return list(keys)
        chosen = []
        for key in keys:
            (kind, number), regime, asid, _ = key
            if regime != REGIME_SATP:
                continue
            if fence["page_valid"]:
                page = fence["page"]
                covers = (number == page >> 9) if kind == "region" else number == page
                if not covers:
                    continue
            if fence["asid_valid"] and asid != fence["asid"]:
                continue
            chosen.append(key)
        return chosen


class Contents:
    """The translations that the L2 must still hold, with no fence since their install.

    An entry is keyed by its page and context (regime, ASID, VMID), and an install
    replaces the entry of the same page and context. A 4 KiB set is taken as
    VPN modulo SETS, and while no set has held more than WAYS entries and the
    CAM no more than its size, no entry can have been replaced, so every
    installed one must hit. Past that the model holds no opinion."""

    def __init__(self, sets, ways, super_entries):
        self.sets = sets
        self.ways = ways
        self.super_entries = super_entries
        self.pages = {}  # set -> {(key, vpn): entry}
        self.superpages = {}  # key -> entry
        self.overflow = False

    def install(self, key, entry):
        if entry["level"] == 0:
            held = self.pages.setdefault(entry["vpn"] % self.sets, {})
            held[(key, entry["vpn"])] = entry
            self.overflow |= len(held) > self.ways
        else:
            self.superpages[key] = entry
            self.overflow |= len(self.superpages) > self.super_entries

    def lookup(self, key, vpn):
        """The entry that a lookup of `vpn` in the context of `key` must hit, or None."""
        if self.overflow:
            return None
        held = self.pages.get(vpn % self.sets, {})
        return held.get((key, vpn)) or self.superpages.get(key)
