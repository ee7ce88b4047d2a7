"""Channel buffer order."""

import tdm_words as tw


class ChannelOrder:
    """The PRBs that hold a state entry and a channel entry, in the order the bench adds them.

    The head is given on chan_oldest one cycle late, as the channel buffer registers it. A PRB
    leaves when the front end releases its name, or when its state entry is popped while its
    job has ended, which stands for the buffer's own release of an ended job's entries. The
    erased field is set for a PRB that the bench builds erased. An entry with shown set is given
    with those fields changed, as a bench fault.
    """

    def __init__(self):
        self.entries = []
        self.driven = 0

    def add(self, entry):
        self.entries.append(entry)

    def restart(self, entries):
        self.entries = list(entries)
        self.driven = 0

    def release(self, seq, prb):
        for entry in self.entries:
            if (entry.seq, entry.prb) == (seq, prb):
                self.entries.remove(entry)
                return True
        return False

    def release_entry(self, index):
        for entry in self.entries:
            if entry.chan_entry == index:
                self.entries.remove(entry)
                return True
        return False

    def popped(self, entry, ended):
        if (ended >> entry.seq) & 1 and entry in self.entries:
            self.entries.remove(entry)

    def oldest(self):
        if not self.entries:
            return 0
        head = self.entries[0]
        fields = {"valid": 1, "erased": int(head.erased), "seq": head.seq, "prb": head.prb,
                  "entry": head.chan_entry}
        fields.update(head.shown or {})
        return tw.pack(tw.CHAN_OLDEST, fields)

    def drive(self, dut):
        dut.chan_oldest.value = self.driven
        self.driven = self.oldest()
