# Ouidah-RX C model through ctypes

import ctypes as C
import os
import re

import numpy as np

NUM_ANT = 4
MAX_PKTS = 64


CHAN_FLAT, CHAN_RAYLEIGH, CHAN_SAME_COLS, CHAN_IDENTITY = range(4)


HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "oui_model.h")
C_TYPES = {"int": C.c_int, "long": C.c_long, "double": C.c_double, "uint32_t": C.c_uint32,
           "int32_t": C.c_int32, "uint64_t": C.c_uint64, "uint8_t": C.c_uint8}


def parse_structs(path=HEADER):
    """ctypes classes for the plain typedef structs of the model header."""
    text = re.sub(r"/\*.*?\*/", "", open(path).read(), flags=re.S)
    defines = {m.group(1): int(m.group(2))
               for m in re.finditer(r"#define\s+(\w+)\s+\(?(-?\d+)\)?", text)}
    types = dict(C_TYPES)
    for body, name in re.findall(r"typedef struct\s*\{([^{}]*)\}\s*(\w+);", text):
        fields = []
        for line in body.split(";"):
            m = re.match(r"\s*(?:const\s+)?(\w+)\s*(\*?)\s*(\w+)\s*(?:\[(\w+)\])?\s*$", line)
            if not m:
                continue
            ctype = types.get(m.group(1), C.c_void_p if m.group(2) else None)
            if ctype is None:
                raise RuntimeError("unknown type %s in %s" % (m.group(1), name))
            if m.group(2):
                ctype = C.POINTER(ctype) if ctype is not C.c_void_p else C.c_void_p
            if m.group(4):
                size = m.group(4)
                ctype = ctype * (defines[size] if size in defines else int(size))
            fields.append((m.group(3), ctype))
        types[name] = type(name, (C.Structure,), {"_fields_": fields})
    return types


def parse_record_kinds(path=HEADER):
    """Record kind numbers of enum oui_rec_kind, by name without the OUI_REC_ prefix."""
    text = re.sub(r"/\*.*?\*/", "", open(path).read(), flags=re.S)
    body = re.search(r"enum oui_rec_kind\s*\{([^}]*)\}", text).group(1)
    kinds, value = {}, 0
    for item in body.split(","):
        m = re.match(r"\s*OUI_REC_(\w+)\s*(?:=\s*(\d+))?\s*$", item)
        if not m:
            continue
        value = int(m.group(2)) if m.group(2) else value
        kinds[m.group(1)] = value
        value += 1
    return kinds


STRUCTS = parse_structs()
REC = parse_record_kinds()
Cfg = STRUCTS["oui_cfg_t"]
PktCfg = STRUCTS["oui_pkt_cfg_t"]
Scn = STRUCTS["oui_scn_t"]
Truth = STRUCTS["oui_truth_t"]
Beat = STRUCTS["oui_beat_t"]
Rec = STRUCTS["oui_rec_t"]


class Run(C.Structure):
    _fields_ = [("stream", C.c_void_p), ("rx", C.c_void_p)]


def load(path=None):
    """Open the shared library and declare the calls used here."""
    path = path or os.environ.get("OUI_MODEL_LIB", "build/backmodel/liboui_model.so")
    lib = C.CDLL(os.path.abspath(path))
    lib.oui_scn_default.argtypes = [C.POINTER(Scn)]
    lib.oui_pkt_default.argtypes = [C.POINTER(PktCfg)]
    lib.oui_run.argtypes = [C.POINTER(Scn), C.POINTER(Run)]
    lib.oui_run.restype = C.c_int
    lib.oui_run_free.argtypes = [C.POINTER(Run)]
    lib.oui_model_error.restype = C.c_char_p
    lib.oui_stream_len.argtypes = [C.c_void_p]
    lib.oui_stream_len.restype = C.c_long
    lib.oui_stream_set.argtypes = [C.c_void_p, C.c_long, C.POINTER(C.c_uint32)]
    lib.oui_stream_truth.argtypes = [C.c_void_p, C.c_int, C.POINTER(Truth)]
    lib.oui_stream_truth.restype = C.c_int
    lib.oui_rx_num_beats.argtypes = [C.c_void_p]
    lib.oui_rx_num_beats.restype = C.c_long
    lib.oui_rx_beat.argtypes = [C.c_void_p, C.c_long]
    lib.oui_rx_beat.restype = C.POINTER(Beat)
    lib.oui_rx_num_recs.argtypes = [C.c_void_p, C.c_int]
    lib.oui_rx_num_recs.restype = C.c_long
    lib.oui_rx_rec.argtypes = [C.c_void_p, C.c_int, C.c_long, C.POINTER(Rec)]
    lib.oui_rx_rec.restype = C.c_int
    return lib


def new_scenario(lib):
    scn = Scn()
    lib.oui_scn_default(C.byref(scn))
    return scn


class Model:
    """One run of the C model on a scenario: stream, receiver, beats and records."""

    def __init__(self, lib, scn):
        self.lib = lib
        self.run = Run()
        if lib.oui_run(C.byref(scn), C.byref(self.run)) != 0 or not self.run.rx:
            raise RuntimeError("model run failed: %s" % lib.oui_model_error().decode())

    def close(self):
        if self.run.rx or self.run.stream:
            self.lib.oui_run_free(C.byref(self.run))
            self.run = Run()

    def samples(self):
        """ADC stream as complex values shaped (sets, antennas)."""
        n = self.lib.oui_stream_len(self.run.stream)
        words = np.zeros((n, NUM_ANT), dtype=np.int64)
        word = (C.c_uint32 * NUM_ANT)()
        for i in range(n):
            self.lib.oui_stream_set(self.run.stream, i, word)
            words[i] = word[:]
        re = (words >> 12) & 0xFFF
        im = words & 0xFFF
        re = np.where(re >= 2048, re - 4096, re)
        im = np.where(im >= 2048, im - 4096, im)
        return re + 1j * im

    def beats(self):
        n = self.lib.oui_rx_num_beats(self.run.rx)
        out = []
        for i in range(n):
            b = self.lib.oui_rx_beat(self.run.rx, i).contents
            out.append((b.data, b.user, b.last))
        return out

    def records(self, kind):
        n = self.lib.oui_rx_num_recs(self.run.rx, REC[kind])
        out = []
        rec = Rec()
        for i in range(n):
            self.lib.oui_rx_rec(self.run.rx, REC[kind], i, C.byref(rec))
            out.append((rec.smp, rec.pkt, [rec.v[j] for j in range(rec.n)]))
        return out

    def truth(self, pkt, nss, n_sym):
        t = Truth()
        if self.lib.oui_stream_truth(self.run.stream, pkt, C.byref(t)) != 0:
            raise RuntimeError("no truth for packet %d" % pkt)
        count = n_sym * nss * t.n_bits
        bits = np.ctypeslib.as_array(t.bits, shape=(count,)).reshape(n_sym, nss, t.n_bits)
        return {"stf": t.stf_smp, "p0": t.p0_smp, "end": t.end_smp, "info": t.hdr_info,
                "bits": bits.astype(np.int64).copy()}


def unpack_beat(data, user):
    """Fields of one beat and its six LLRs."""
    llr = [(data >> (6 * i)) & 0x3F for i in range(6)]
    llr = [v - 64 if v >= 32 else v for v in llr]
    tone = (user >> 2) & 0x7F
    return {"tag": (user >> 22) & 0xF, "hdr": (user >> 21) & 1, "sym": (user >> 9) & 0xFFF,
            "tone": tone - 128 if tone >= 64 else tone, "stream": user & 3, "llr": llr}
