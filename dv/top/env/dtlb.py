class DtlbModel:
    """The DTLB: one answer per port a cycle after each request, misses and refills.

    With a zero miss rate every page hits. Otherwise every page starts
    uninstalled, a lookup of an installed page finds it evicted at the miss
    rate, and a miss starts a walk that installs the page and pulses
    i_tlb_refill some cycles later (possibly in the cycle of the miss answer).
    A refilled page stays installed for `tlb_protect` cycles so that a
    replay can use it. Fault pages answer their fault at once, with the GPA
    of a guest-page fault. With `tlb_fault_bits` "all" a page in several
    fault sets raises every one of its fault bits, which the LSU must rank.
    """

    def __init__(self, cfg, knobs, rng, pages, sb, counters):
        self.cfg = cfg
        self.knobs = knobs
        self.rng = rng
        self.pages = pages
        self.sb = sb
        self.counters = counters
        self.reset()

    def reset(self):
        self.answers = [None] * self.cfg.tlb_ports
        self.installed = {}
        self.walks = {}

    def drive(self, c, drive):
        for port, answer in enumerate(self.answers):
            if answer is None:
                continue
            hit, ppn, page_fault, access_fault, guest_fault, gpa, implicit = answer
            drive.tlb_hit[port] = hit
            drive.tlb_ppn[port] = ppn
            drive.tlb_page_fault[port] = page_fault
            drive.tlb_access_fault[port] = access_fault
            drive.tlb_guest_fault[port] = guest_fault
            drive.tlb_gpa[port] = gpa
            drive.tlb_gpa_implicit[port] = implicit
            if port == self.cfg.tlb_ports - 1 and not (hit or page_fault or access_fault or guest_fault):
                self.sb.store_miss_answered(c)
        self.answers = [None] * self.cfg.tlb_ports

        done = [vpn for vpn, cycle in self.walks.items() if cycle <= c]
        for vpn in done:
            del self.walks[vpn]
            self.installed[vpn] = c + self.knobs.tlb_protect
        if done or (self.knobs.tlb_spurious_refill_rate
                    and self.rng.random() < self.knobs.tlb_spurious_refill_rate):
            drive.tlb_refill = 1

    def observe(self, c, post):
        knobs = self.knobs
        for port in range(self.cfg.tlb_ports):
            if not post.tlb_valid[port]:
                continue
            vpn = post.tlb_vpn[port]
            faults = self.pages.faults(vpn)
            if faults:
                if knobs.tlb_fault_bits != "all":
                    faults = faults[:1]
                gpa, implicit = self.pages.guest_faults[vpn] if "guest" in faults else (0, False)
                self.answers[port] = (0, 0, int("page" in faults), int("access" in faults),
                                      int("guest" in faults), gpa, int(implicit))
                continue
            if knobs.tlb_miss_rate:
                protect = self.installed.get(vpn)
                if protect is not None and protect <= c and self.rng.random() < knobs.tlb_miss_rate:
                    del self.installed[vpn]
                    protect = None
                if protect is None:
                    self.answers[port] = (0, 0, 0, 0, 0, 0, 0)
                    self.counters.tlb_misses += 1
                    if vpn not in self.walks:
                        self.walks[vpn] = c + 1 + self.rng.randint(*knobs.tlb_walk)
                    continue
            self.answers[port] = (1, self.pages.ppn(vpn), 0, 0, 0, 0, 0)
