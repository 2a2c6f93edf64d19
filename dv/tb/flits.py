from .defs import D

PARITY_SLICE = 32


class Layout:
    """Fields in LSB order, widths taken from the next field's LSB and the flit width."""

    def __init__(self, name, width, parity_width, fields):
        self.name = name
        self.width = width
        self.parity_width = parity_width
        self.fields = []
        for index, (field, lsb) in enumerate(fields):
            msb_next = fields[index + 1][1] if index + 1 < len(fields) else width
            self.fields.append((field, lsb, msb_next - lsb))
        expected = (width + PARITY_SLICE - 1) // PARITY_SLICE
        if expected != parity_width:
            raise ValueError(f"{name}: {parity_width} parity bits for {width} flit bits")

    def pack(self, **values):
        flit = 0
        for field, lsb, width in self.fields:
            value = values.pop(field, 0)
            if value < 0 or value >> width:
                raise ValueError(f"{self.name}.{field}={value:#x} does not fit {width} bits")
            flit |= value << lsb
        if values:
            raise KeyError(f"{self.name}: unknown fields {sorted(values)}")
        return flit

    def unpack(self, flit):
        return {field: (flit >> lsb) & ((1 << width) - 1) for field, lsb, width in self.fields}

    def width_of(self, field):
        for name, _, width in self.fields:
            if name == field:
                return width
        raise KeyError(field)


def parity(flit, parity_width):
    bits = 0
    for index in range(parity_width):
        chunk = (flit >> (index * PARITY_SLICE)) & 0xFFFFFFFF
        bits |= (chunk.bit_count() & 1) << index
    return bits


def parity_ok(flit, par, parity_width):
    return parity(flit, parity_width) == par


REQ = Layout("s_req", D.REQ_W, D.REQ_PAR_W, [
    ("rid", D.REQ_RID_LSB), ("seq", D.REQ_SEQ_LSB), ("ack", D.REQ_ACK_LSB),
    ("opc", D.REQ_OPC_LSB), ("size", D.REQ_SIZE_LSB), ("addr", D.REQ_ADDR_LSB),
    ("opnd", D.REQ_OPND_LSB),
])
RSP = Layout("m_rsp", D.RSP_W, D.RSP_PAR_W, [
    ("rid", D.RSP_RID_LSB), ("seq", D.RSP_SEQ_LSB), ("status", D.RSP_STATUS_LSB),
    ("value", D.RSP_VALUE_LSB),
])
EVT = Layout("m_evt", D.EVT_W, D.EVT_PAR_W, [
    ("kind", D.EVT_KIND_LSB), ("rid", D.EVT_RID_LSB), ("bar", D.EVT_BAR_LSB),
    ("gen", D.EVT_GEN_LSB),
])
HREQ = Layout("m_hreq", D.HREQ_W, D.HREQ_PAR_W, [
    ("type", D.HREQ_TYPE_LSB), ("tag", D.HREQ_TAG_LSB), ("line", D.HREQ_LINE_LSB),
    ("credit", D.HREQ_CREDIT_LSB), ("dirty", D.HREQ_DIRTY_LSB), ("beat", D.HREQ_BEAT_LSB),
    ("data", D.HREQ_DATA_LSB), ("poison", D.HREQ_POISON_LSB),
])
HGNT = Layout("s_hgnt", D.HGNT_W, D.HGNT_PAR_W, [
    ("type", D.HGNT_TYPE_LSB), ("tag", D.HGNT_TAG_LSB), ("beat", D.HGNT_BEAT_LSB),
    ("data", D.HGNT_DATA_LSB), ("poison", D.HGNT_POISON_LSB),
])
SNP = Layout("s_snp", D.SNP_W, D.SNP_PAR_W, [
    ("type", D.SNP_TYPE_LSB), ("id", D.SNP_ID_LSB), ("line", D.SNP_LINE_LSB),
])
SNPRSP = Layout("m_snprsp", D.SNPRSP_W, D.SNPRSP_PAR_W, [
    ("id", D.SNPRSP_ID_LSB), ("data_flag", D.SNPRSP_DATA_FLAG_LSB),
    ("beat", D.SNPRSP_BEAT_LSB), ("dirty", D.SNPRSP_DIRTY_LSB),
    ("data", D.SNPRSP_DATA_LSB), ("poison", D.SNPRSP_POISON_LSB),
])
