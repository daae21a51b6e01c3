"""Sparse byte memory shared by the model and the testbench."""

PAGE = 4096


class SparseMemory:
    """Bytes that were never written read as zero."""

    def __init__(self):
        self.pages = {}

    def read(self, address, length, **kwargs):
        data = bytearray()
        while length > 0:
            offset = address % PAGE
            count = min(PAGE - offset, length)
            page = self.pages.get(address - offset)
            data += page[offset:offset + count] if page is not None else bytes(count)
            address += count
            length -= count
        return bytes(data)

    def write(self, address, data, **kwargs):
        position = 0
        while position < len(data):
            offset = address % PAGE
            count = min(PAGE - offset, len(data) - position)
            page = self.pages.setdefault(address - offset, bytearray(PAGE))
            page[offset:offset + count] = data[position:position + count]
            address += count
            position += count

    def clear(self):
        self.pages.clear()
