class SparseMemory:
    """Byte-addressed 32-bit memory, zero where never written.

    The testbench may replace this with any object that has the same
    read(addr, n) and write(addr, data) methods, for example one backed by
    its AXI memory model.
    """

    PAGE = 4096

    def __init__(self):
        self.pages = {}

    def _page(self, number):
        page = self.pages.get(number)
        if page is None:
            page = self.pages[number] = bytearray(self.PAGE)
        return page

    def read(self, addr, n):
        out = bytearray()
        while n:
            addr &= 0xFFFFFFFF
            offset = addr % self.PAGE
            take = min(n, self.PAGE - offset)
            page = self.pages.get(addr // self.PAGE)
            out += page[offset : offset + take] if page else bytes(take)
            addr += take
            n -= take
        return bytes(out)

    def write(self, addr, data):
        data = bytes(data)
        while data:
            addr &= 0xFFFFFFFF
            offset = addr % self.PAGE
            take = min(len(data), self.PAGE - offset)
            self._page(addr // self.PAGE)[offset : offset + take] = data[:take]
            addr += take
            data = data[take:]

    def copy(self):
        other = SparseMemory()
        other.pages = {number: bytearray(page) for number, page in self.pages.items()}
        return other

    def differences(self, other, limit=8):
        found = []
        for number in sorted(set(self.pages) | set(other.pages)):
            mine = self.read(number * self.PAGE, self.PAGE)
            theirs = other.read(number * self.PAGE, self.PAGE)
            if mine == theirs:
                continue
            for offset in range(self.PAGE):
                if mine[offset] != theirs[offset]:
                    found.append((number * self.PAGE + offset, mine[offset], theirs[offset]))
                    if len(found) >= limit:
                        return found
        return found
