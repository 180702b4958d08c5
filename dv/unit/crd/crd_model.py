# ============================================================================
# crd_model.py : reference model of the link credit counters
# ============================================================================
"""Cycle model of dsl_crd written from its description. Outputs are
registered, so outputs() gives what the block shows in a cycle and step()
applies the inputs of that cycle."""

VCS = (1, 2, 3)
CAPACITY = {1: 128, 2: 256, 3: 4}
CCNT_MAX = 255


class CrdModel:
    def __init__(self):
        self.tx = {vc: 0 for vc in VCS}
        self.occupied = {vc: 0 for vc in VCS}
        self.pending = {vc: 0 for vc in VCS}
        self.adv = {vc: 0 for vc in VCS}
        self.turn = 1
        self.offer = None
        self.lnk_up_seen = False

    # Outputs of the current cycle
    def avail(self):
        return {vc: self.tx[vc] > 0 for vc in VCS}

    def more(self):
        return {vc: self.tx[vc] > 1 for vc in VCS}

    def outputs(self):
        return {
            "avail": self.avail(),
            "more": self.more(),
            "adv": dict(self.adv),
            "offer": self.offer,
        }

    def step(self, lnk_up, loss, capture, peer, consume, ret, msgs, frees, taken):
        """peer: dict of advertised values or None; consume, msgs, frees: sets
        of VCs; ret: (vc, cnt) or None; taken: bool."""
        # Transmit counters
        for vc in VCS:
            if loss:
                self.tx[vc] = 0
            elif peer is not None:
                self.tx[vc] = peer[vc]
            else:
                value = self.tx[vc]
                if ret is not None and ret[0] == vc:
                    value += ret[1]
                if vc in consume:
                    if value == 0:
                        raise AssertionError(f"VC {vc} consumed without credit")
                    value -= 1
                self.tx[vc] = value

        # Receive slots
        for vc in VCS:
            self.occupied[vc] += (vc in msgs) - (vc in frees)
            if capture:
                self.pending[vc] = 0
                self.adv[vc] = CAPACITY[vc] - self.occupied[vc]
            else:
                if taken and self.offer is not None and self.offer[0] == vc:
                    self.pending[vc] -= self.offer[1]
                self.pending[vc] += vc in frees
        if taken and self.offer is not None:
            self.turn = self.offer[0] % 3 + 1

        # Next offer, round robin from the VC after the last one returned
        self.offer = None
        if lnk_up:
            for step in range(3):
                vc = (self.turn - 1 + step) % 3 + 1
                if self.pending[vc] > 0:
                    self.offer = (vc, min(self.pending[vc], CCNT_MAX))
                    break
