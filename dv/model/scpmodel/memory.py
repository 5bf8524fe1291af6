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
