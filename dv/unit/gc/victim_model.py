"""Victim selection as the design specification states it (Victim selection)."""

BUCKETS = 64
GENERATIONS = 8
ROOT_SBS = 2
EPOCH_MOD = 256

FREE, OPEN, CLOSED, COLLECTING, GATED, CHECKPOINT, ROOT, QUARANTINE = range(8)


def weight(bucket):
    return (2 * 65536 * (127 - 2 * bucket) + (129 + 2 * bucket)) // (2 * (129 + 2 * bucket))


def capacity(dies, planes, wls):
    return 12 * planes * dies * wls


def threshold(bucket, cap):
    # lowest count of a bucket, ceil(b x C / 64)
    return -(-bucket * cap // BUCKETS)


class Info:
    __slots__ = ("count", "state", "protected", "epoch")

    def __init__(self, count=0, state=FREE, protected=False, epoch=0):
        self.count = count
        self.state = state
        self.protected = protected
        self.epoch = epoch

    def copy(self):
        return Info(self.count, self.state, self.protected, self.epoch)


class VictimModel:
    """Lists keyed by absolute epoch; the eight newest epochs are the generations."""

    def __init__(self, cap):
        self.cap = cap
        self.epoch = 0
        self.closes = 0
        self.lists = {}
        self.place = {}
        # a chosen victim counts as collecting until the tracker reports it ineligible
        self.chosen = set()

    def bucket(self, count):
        return min(BUCKETS - 1, BUCKETS * count // self.cap)

    @staticmethod
    def eligible(sb, info):
        return sb >= ROOT_SBS and info.state == CLOSED and not info.protected and info.count > 0

    def _append(self, sb, epoch, bucket):
        self.lists.setdefault(epoch, {}).setdefault(bucket, []).append(sb)
        self.place[sb] = (epoch, bucket)

    def _remove(self, sb):
        epoch, bucket = self.place.pop(sb)
        members = self.lists[epoch][bucket]
        members.remove(sb)
        if not members:
            del self.lists[epoch][bucket]

    def apply(self, sb, is_close, info, epoch_closes):
        """One tracker event: list change first, then the epoch end a close may cause."""
        listed = sb in self.place
        if not self.eligible(sb, info):
            self.chosen.discard(sb)
            if listed:
                self._remove(sb)
        elif sb in self.chosen:
            pass
        elif listed:
            epoch, bucket = self.place[sb]
            if self.bucket(info.count) != bucket:
                self._remove(sb)
                self._append(sb, epoch, self.bucket(info.count))
        else:
            # a generation that has been spliced away is replaced by the oldest one
            age = (self.epoch - info.epoch) % EPOCH_MOD
            epoch = self.epoch - min(age, GENERATIONS - 1)
            self._append(sb, epoch, self.bucket(info.count))
        if is_close:
            self.closes += 1
            if self.closes >= max(epoch_closes, 1):
                self.closes = 0
                self.end_epoch()

    def end_epoch(self):
        oldest = self.epoch - (GENERATIONS - 1)
        older = self.lists.pop(oldest, {})
        younger = self.lists.setdefault(oldest + 1, {})
        for bucket, members in older.items():
            younger[bucket] = members + younger.get(bucket, [])
            for sb in members:
                self.place[sb] = (oldest + 1, bucket)
        self.epoch += 1

    def choose(self):
        """Head of the best list, removed and held as chosen; None when every list is empty."""
        best = None
        for epoch in range(self.epoch - (GENERATIONS - 1), self.epoch + 1):
            buckets = self.lists.get(epoch)
            if not buckets:
                continue
            bucket = min(buckets)
            score = weight(bucket) * (self.epoch - epoch + 1)
            # oldest first, so an equal score keeps the older generation
            if best is None or score > best[0]:
                best = (score, epoch, bucket)
        if best is None:
            return None
        sb = self.lists[best[1]][best[2]][0]
        self._remove(sb)
        self.chosen.add(sb)
        return sb

    def listed(self):
        return len(self.place)
