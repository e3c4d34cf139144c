"""Field layouts of the L2's ports and a page-table model that the tests check fills against."""

import hashlib

VPN_W = 52
PPN_W = 44
GPA_W = 50
ASID_W = 16
VMID_W = 14

REGIME_SATP = 2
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
    """Sv39-style leaves of one address space per ASID.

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

    def key(self, vpn, asid):
        return (self.unit(vpn), asid)

    def write(self, vpn, asid, rng):
        key = self.key(vpn, asid)
        self.version[key] = self.version.get(key, 0) + 1
        self.dirty[key] = rng.random() < 0.7
        self.invalid[key] = rng.random() < 0.1

    def base(self, key, version):
        return digest("ppn", key, version) & ((1 << (PPN_W - 9)) - 1)

    def ppn(self, vpn, asid, version):
        key = self.key(vpn, asid)
        if key[0][0] == "region":
            return (self.base(key, version) << 9) | (vpn & 0x1FF)
        return self.base(key, version) << 9 | (digest("low", key) & 0x1FF)

    def walk(self, miss):
        """Fault kind and entry of a walk for `miss` that reads the tables now."""
        vpn, asid = miss["vpn"], miss["asid"]
        key = self.key(vpn, asid)
        version = self.version.get(key, 0)
        dirty = self.dirty.get(key, True)
        if self.invalid.get(key, False) or (miss["access"] == ACCESS_WRITE and not dirty):
            return FAULT_PAGE, None
        superpage = key[0][0] == "region"
        leaf_level = 1 if superpage else 0
        level = 0 if (superpage and (vpn >> 9) in self.split) else leaf_level
        entry_vpn = vpn & ~0x1FF if level else vpn
        entry = {"vpn": entry_vpn, "regime": REGIME_SATP, "asid": asid, "vmid": 0,
                 "global_map": 0, "level": level, "leaf_level": leaf_level,
                 "ppn": self.ppn(vpn, asid, version), "s_perm": pack_perm(d=int(dirty)),
                 "g_perm": pack_perm(u=1), "pmp": 7}
        return FAULT_NONE, entry

    def version_of(self, vpn, asid, ppn):
        """The version whose physical page `ppn` is for `vpn`, or None."""
        key = self.key(vpn, asid)
        for version in range(self.version.get(key, 0), -1, -1):
            if self.ppn(vpn, asid, version) == ppn:
                return version
        return None

    def fence_keys(self, fence, keys):
        """The translation keys among `keys` that `fence` names."""
        chosen = []
        for key in keys:
            (kind, number), asid = key
            if fence["page_valid"]:
                page = fence["page"]
                covers = (number == page >> 9) if kind == "region" else number == page
                if not covers:
                    continue
            if fence["asid_valid"] and asid != fence["asid"]:
                continue
            chosen.append(key)
        return chosen
