#!/usr/bin/env python3
"""Register map and frame-context layout of Firth-J2K, and their generator.

This file is the one source of the register map. Running it writes the C
header for software, the RTL constant package and the register tables of the
interface specification:

    python3 regs/fj_regs.py
"""

import pathlib
import sys

GLOBAL_BASE = 0x0000
CHANNEL_BASE = 0x1000
CHANNEL_STRIDE = 0x100
NUM_CHANNELS = 8
ID_VALUE = 0x464A324B
VERSION_VALUE = 0x00010000

# Access types
#   RO   read only, writes ignored
#   RW   read and write
#   RWS  shadow configuration, copied to the pending copy by DESC_PUSH with APPLY
#   RWL  live ring setting, writable only while the channel is disabled and idle
#   W1C  write one to clear
#   WO   write only, reads return zero

# (name, offset, access, reset, description, fields)
# field: (name, lsb, width, description)
GLOBAL_REGS = [
    ("ID", 0x000, "RO", ID_VALUE, "Block identifier", [
        ("VALUE", 0, 32, "Always 0x464A324B"),
    ]),
    ("VERSION", 0x004, "RO", VERSION_VALUE, "Register map version", [
        ("MINOR", 0, 16, "Minor version"),
        ("MAJOR", 16, 16, "Major version"),
    ]),
    ("IRQ_PENDING", 0x008, "RO", 0, "Interrupt outputs", [
        ("IRQ", 0, 8, "Current level of irq[7:0]"),
    ]),
    ("CAPS", 0x00C, "RO", 0x00854618, "Build parameters", [
        ("SLOTS", 0, 8, "Block slots (24)"),
        ("CODERS", 8, 4, "Block coders (6)"),
        ("LAYERS", 12, 4, "Maximum quality layers (4)"),
        ("LEVELS", 16, 4, "Maximum decomposition levels (5)"),
        ("CHANNELS", 20, 4, "Channels (8)"),
    ]),
]

EVENT_FIELDS = [
    ("DONE", 0, 1, "A completion entry was pushed"),
    ("CONFIG", 1, 1, "A frame ended with status CONFIG"),
    ("BUDGET", 2, 1, "A frame ended with status BUDGET"),
    ("AXI", 3, 1, "A frame ended with status AXI"),
    ("RING", 4, 1, "A frame ended with status RING"),
    ("CODER_OVERFLOW", 5, 1, "A block dropped passes to fit its coder buffer"),
    ("CLIP", 6, 1, "A coefficient was clipped to 16 magnitude bits"),
]

CHANNEL_REGS = [
    ("CH_CTRL", 0x00, "RW", 0, "Channel control", [
        ("ENABLE", 0, 1, "Frames may start on this channel"),
    ]),
    ("CH_STATUS", 0x04, "RO", 0, "Channel status", [
        ("BUSY", 0, 1, "At least one frame is in flight"),
        ("DESC_COUNT", 4, 3, "Descriptors queued (0 to 4)"),
        ("COMPL_COUNT", 8, 3, "Completion entries queued (0 to 4)"),
        ("PENDING", 12, 1, "A pending configuration copy waits for its frame"),
        ("IN_FLIGHT", 16, 3, "Frames started and not yet completed"),
    ]),
    ("INT_STATUS", 0x08, "W1C", 0, "Sticky events", EVENT_FIELDS),
    ("INT_ENABLE", 0x0C, "RW", 0, "Interrupt enables, same layout as INT_STATUS", EVENT_FIELDS),
    ("CFG_FORMAT", 0x10, "RWS", 0x00050080, "Frame format and coding options", [
        ("FORMAT", 0, 2, "0 one component, 1 three components 4:4:4, 2 three components 4:2:2"),
        ("DEPTH", 4, 4, "Bits per sample, 8 to 12"),
        ("MCT", 8, 2, "0 none, 1 RCT, 2 ICT (three components 4:4:4 only)"),
        ("FILTER", 12, 1, "0 reversible 5/3, 1 irreversible 9/7"),
        ("LEVELS", 16, 3, "Decomposition levels, 0 to 5"),
        ("BLOCK32", 20, 1, "0 64x64 code-blocks, 1 32x32 code-blocks"),
        ("TILE_PARTS", 22, 1, "0 one tile-part per tile, 1 a tile-part at each step of the progression's first index (layer, resolution or component), except PCRL"),
        ("LAYERS_M1", 24, 2, "Quality layers minus one"),
        ("ORDER", 28, 3, "0 LRCP, 1 RLCP, 2 RPCL, 3 PCRL, 4 CPRL"),
    ]),
    ("CFG_FRAME_SIZE", 0x14, "RWS", 0, "Frame size in samples of component 0", [
        ("WIDTH", 0, 13, "Width, 1 to 4096"),
        ("HEIGHT", 16, 13, "Height, 1 to 4096"),
    ]),
    ("CFG_TILE_SIZE", 0x18, "RWS", 0, "Nominal tile size on the reference grid", [
        ("WIDTH", 0, 11, "Tile width XTsiz, 1 to 1024"),
        ("HEIGHT", 16, 12, "Tile height YTsiz, 1 to 2048"),
    ]),
    ("CFG_IMAGE_OFFSET", 0x1C, "RWS", 0, "Image area offset on the reference grid", [
        ("X", 0, 12, "XOsiz"),
        ("Y", 16, 12, "YOsiz"),
    ]),
    ("CFG_TILE_OFFSET", 0x20, "RWS", 0, "Tile grid offset on the reference grid", [
        ("X", 0, 12, "XTOsiz, at most XOsiz"),
        ("Y", 16, 12, "YTOsiz, at most YOsiz"),
    ]),
    ("CFG_PRECINCT0", 0x24, "RWS", 0xFFFFFFFF, "Precinct exponents of resolutions 0 to 3", [
        ("R0", 0, 8, "PPx in bits 3:0, PPy in bits 7:4"),
        ("R1", 8, 8, "Resolution 1"),
        ("R2", 16, 8, "Resolution 2"),
        ("R3", 24, 8, "Resolution 3"),
    ]),
    ("CFG_PRECINCT1", 0x28, "RWS", 0x0000FFFF, "Precinct exponents of resolutions 4 and 5", [
        ("R4", 0, 8, "Resolution 4"),
        ("R5", 8, 8, "Resolution 5"),
    ]),
    ("CFG_QUANT", 0x2C, "RWS", 2, "Quantization", [
        ("GUARD", 0, 3, "Guard bits, 0 to 7"),
    ]),
    ("CFG_BUDGET", 0x30, "RWS", 0, "Frame budget in bytes, the whole codestream from SOC to EOC", [
        ("BYTES", 0, 32, "Budget"),
    ]),
    ("CFG_THRESHOLD", 0x34, "RWS", 0, "Slope threshold of the last layer, log2 domain", [
        ("VALUE", 0, 16, "Signed, 8 fractional bits"),
        ("LOAD", 31, 1, "Load VALUE into the adapted threshold when this copy is applied"),
    ]),
    ("CFG_LAYER_OFFSET", 0x38, "RWS", 0, "Threshold offset of each layer above the last, log2 domain", [
        ("L0", 0, 8, "Layer 0, unsigned, 4 fractional bits"),
        ("L1", 8, 8, "Layer 1"),
        ("L2", 16, 8, "Layer 2"),
        ("L3", 24, 8, "Layer 3"),
    ]),
    ("CFG_SCHED", 0x3C, "RWS", 0x00000801, "Dispatch weight and shares", [
        ("WEIGHT", 0, 4, "Weight, 1 to 15"),
        ("COMMON_CAP", 8, 4, "Common slots the channel may hold, 0 to 8"),
        ("JOB_CAP", 16, 16, "Largest estimated work of one coder job, 0 for whole blocks"),
    ]),
] + [
    ("CFG_QSTEP%d" % k, 0x40 + 4 * k, "RWS", 0x08000800,
     "Step sizes of subbands %d and %d" % (2 * k, 2 * k + 1), [
         ("STEP%d" % (2 * k), 0, 16, "Exponent in bits 15:11, mantissa in bits 10:0"),
         ("STEP%d" % (2 * k + 1), 16, 16, "Same layout"),
     ]) for k in range(8)
] + [
    ("OUT_RING_BASE", 0x60, "RWL", 0, "Output ring base address", [
        ("ADDR", 0, 32, "Byte address, 16-byte aligned"),
    ]),
    ("OUT_RING_SIZE", 0x64, "RWL", 0, "Output ring size", [
        ("BYTES", 0, 32, "Multiple of 16, at least 32"),
    ]),
    ("OUT_RING_WRPTR", 0x68, "RO", 0, "Hardware write pointer", [
        ("OFFSET", 0, 32, "Byte offset from the base, moved at frame commit"),
    ]),
    ("OUT_RING_RDPTR", 0x6C, "RW", 0, "Software read pointer", [
        ("OFFSET", 0, 32, "Byte offset from the base, multiple of 16, below the size"),
    ]),
    ("COEF_RING_BASE", 0x70, "RWL", 0, "Coefficient scratch ring base", [
        ("ADDR", 0, 32, "Byte address, 16-byte aligned"),
    ]),
    ("COEF_RING_SIZE", 0x74, "RWL", 0, "Coefficient scratch ring size", [
        ("BYTES", 0, 32, "Multiple of 16"),
    ]),
    ("CODED_RING_BASE", 0x78, "RWL", 0, "Coded scratch ring base", [
        ("ADDR", 0, 32, "Byte address, 16-byte aligned"),
    ]),
    ("CODED_RING_SIZE", 0x7C, "RWL", 0, "Coded scratch ring size", [
        ("BYTES", 0, 32, "Multiple of 16"),
    ]),
    ("DESC_PLANE0", 0x80, "RW", 0, "Descriptor staging: plane 0 address", [
        ("ADDR", 0, 32, "Byte address of sample (0, 0) of the image area, 2-byte aligned"),
    ]),
    ("DESC_PLANE1", 0x84, "RW", 0, "Descriptor staging: plane 1 address", [
        ("ADDR", 0, 32, "Byte address"),
    ]),
    ("DESC_PLANE2", 0x88, "RW", 0, "Descriptor staging: plane 2 address", [
        ("ADDR", 0, 32, "Byte address"),
    ]),
    ("DESC_STRIDE0", 0x8C, "RW", 0, "Descriptor staging: plane 0 line stride", [
        ("BYTES", 0, 16, "Bytes from one line to the next, even"),
    ]),
    ("DESC_STRIDE1", 0x90, "RW", 0, "Descriptor staging: plane 1 line stride", [
        ("BYTES", 0, 16, "Bytes"),
    ]),
    ("DESC_STRIDE2", 0x94, "RW", 0, "Descriptor staging: plane 2 line stride", [
        ("BYTES", 0, 16, "Bytes"),
    ]),
    ("DESC_TAG", 0x98, "RW", 0, "Descriptor staging: frame tag", [
        ("TAG", 0, 32, "Returned in the completion entry"),
    ]),
    ("DESC_PUSH", 0x9C, "WO", 0, "Push the staged descriptor", [
        ("APPLY", 0, 1, "Copy the shadow configuration into the pending copy"),
    ]),
    ("COMPL_TAG", 0xA0, "RO", 0, "Head completion entry: frame tag", [
        ("TAG", 0, 32, "Tag of the frame's descriptor"),
    ]),
    ("COMPL_OFFSET", 0xA4, "RO", 0, "Head completion entry: codestream start", [
        ("OFFSET", 0, 32, "Byte offset in the output ring"),
    ]),
    ("COMPL_LENGTH", 0xA8, "RO", 0, "Head completion entry: codestream length", [
        ("BYTES", 0, 32, "Bytes from SOC to EOC, zero unless STATUS is OK"),
    ]),
    ("COMPL_STATUS", 0xAC, "RO", 0, "Head completion entry: status", [
        ("STATUS", 0, 3, "0 OK, 1 CONFIG, 2 BUDGET, 3 AXI, 4 RING"),
        ("CODER_OVERFLOW", 8, 1, "A block of the frame dropped passes"),
        ("CLIP", 9, 1, "A coefficient of the frame was clipped"),
        ("VALID", 31, 1, "The queue is not empty"),
    ]),
    ("COMPL_POP", 0xB0, "WO", 0, "Pop the head completion entry", [
        ("POP", 0, 1, "Any write pops"),
    ]),
    ("CH_THRESHOLD", 0xB4, "RO", 0, "Adapted slope threshold of the channel", [
        ("VALUE", 0, 16, "Signed, 8 fractional bits"),
    ]),
]

# Frame-context words: (name, register copied, description)
CONTEXT_WORDS = [
    ("FORMAT", "CFG_FORMAT", ""),
    ("FRAME_SIZE", "CFG_FRAME_SIZE", ""),
    ("TILE_SIZE", "CFG_TILE_SIZE", ""),
    ("IMAGE_OFFSET", "CFG_IMAGE_OFFSET", ""),
    ("TILE_OFFSET", "CFG_TILE_OFFSET", ""),
    ("PRECINCT0", "CFG_PRECINCT0", ""),
    ("PRECINCT1", "CFG_PRECINCT1", ""),
    ("QUANT", "CFG_QUANT", ""),
    ("BUDGET", "CFG_BUDGET", ""),
    ("THRESHOLD", "CFG_THRESHOLD", ""),
    ("LAYER_OFFSET", "CFG_LAYER_OFFSET", ""),
    ("SCHED", "CFG_SCHED", ""),
] + [("QSTEP%d" % k, "CFG_QSTEP%d" % k, "") for k in range(8)] + [
    ("OUT_RING_BASE", "OUT_RING_BASE", ""),
    ("OUT_RING_SIZE", "OUT_RING_SIZE", ""),
    ("COEF_RING_BASE", "COEF_RING_BASE", ""),
    ("COEF_RING_SIZE", "COEF_RING_SIZE", ""),
    ("CODED_RING_BASE", "CODED_RING_BASE", ""),
    ("CODED_RING_SIZE", "CODED_RING_SIZE", ""),
    ("PLANE0", "DESC_PLANE0", ""),
    ("PLANE1", "DESC_PLANE1", ""),
    ("PLANE2", "DESC_PLANE2", ""),
    ("STRIDE0", "DESC_STRIDE0", ""),
    ("STRIDE1", "DESC_STRIDE1", ""),
    ("STRIDE2", "DESC_STRIDE2", ""),
    ("TAG", "DESC_TAG", ""),
    ("SEQ", None, "Frame sequence number of the channel, 0 for the first frame after reset"),
    ("FLAGS", None, "Bit 0: this frame applied a new configuration"),
]

ROOT = pathlib.Path(__file__).resolve().parent.parent
BANNER = "Generated by regs/fj_regs.py from its register table. Do not edit."


def check():
    for regs in (GLOBAL_REGS, CHANNEL_REGS):
        seen = set()
        for name, offset, _, _, _, fields in regs:
            assert offset % 4 == 0 and offset not in seen, name
            seen.add(offset)
            used = 0
            for fname, lsb, width, _ in fields:
                mask = ((1 << width) - 1) << lsb
                assert lsb + width <= 32 and not used & mask, (name, fname)
                used |= mask
    assert max(off for _, off, *_ in CHANNEL_REGS) < CHANNEL_STRIDE
    assert len(CONTEXT_WORDS) <= 64


def c_header():
    out = ["/* %s */" % BANNER, "#ifndef FJ_REGS_H", "#define FJ_REGS_H", ""]
    out += ["#define FJ_NUM_CHANNELS %d" % NUM_CHANNELS,
            "#define FJ_CH_BASE(ch) (0x%04Xu + (unsigned)(ch) * 0x%03Xu)" % (CHANNEL_BASE, CHANNEL_STRIDE),
            ""]
    for regs, prefix in ((GLOBAL_REGS, "FJ_"), (CHANNEL_REGS, "FJ_")):
        for name, offset, _, reset, _, fields in regs:
            out.append("#define %s%s 0x%03Xu" % (prefix, name, offset))
            out.append("#define %s%s_RESET 0x%08Xu" % (prefix, name, reset))
            for fname, lsb, width, _ in fields:
                mask = ((1 << width) - 1) << lsb
                out.append("#define %s%s_%s_SHIFT %d" % (prefix, name, fname, lsb))
                out.append("#define %s%s_%s_MASK 0x%08Xu" % (prefix, name, fname, mask))
            out.append("")
    out.append("/* Frame-context words */")
    for index, (name, _, _) in enumerate(CONTEXT_WORDS):
        out.append("#define FJ_FC_%s %d" % (name, index))
    out += ["", "#endif", ""]
    return "\n".join(out)


def sv_name(name):
    return "".join(part.capitalize() for part in name.lower().split("_"))


def sv_package():
    out = ["// %s" % BANNER, "package fj_regs_pkg;", ""]
    out.append("  localparam logic [15:0] ChannelBase = 16'h%04X;" % CHANNEL_BASE)
    out.append("  localparam logic [15:0] ChannelStride = 16'h%04X;" % CHANNEL_STRIDE)
    out.append("  localparam logic [31:0] IdValue = 32'h%08X;" % ID_VALUE)
    out.append("  localparam logic [31:0] VersionValue = 32'h%08X;" % VERSION_VALUE)
    out.append("")
    for regs in (GLOBAL_REGS, CHANNEL_REGS):
        for name, offset, _, reset, _, fields in regs:
            base = "Reg" + sv_name(name)
            out.append("  localparam logic [15:0] %s = 16'h%03X;" % (base, offset))
            out.append("  localparam logic [31:0] %sReset = 32'h%08X;" % (base, reset))
            for fname, lsb, width, _ in fields:
                out.append("  localparam int unsigned %s%sLsb = %d;" % (base, sv_name(fname), lsb))
                out.append("  localparam int unsigned %s%sWidth = %d;" % (base, sv_name(fname), width))
        out.append("")
    out.append("  // frame-context words")
    out.append("  localparam int unsigned ContextWords = %d;" % len(CONTEXT_WORDS))
    for index, (name, _, _) in enumerate(CONTEXT_WORDS):
        out.append("  localparam logic [5:0] Fc%s = 6'd%d;" % (sv_name(name), index))
    out += ["", "endpackage", ""]
    return "\n".join(out)


def rst_table(regs, title, base_text):
    out = [title, "~" * len(title), "", base_text, ""]
    out += [".. list-table::", "   :header-rows: 1", "   :widths: 8 22 6 12 52", "",
            "   * - Offset", "     - Register", "     - Access", "     - Reset", "     - Fields"]
    for name, offset, access, reset, desc, fields in regs:
        field_text = "; ".join(
            "%s [%s] %s" % (fname, "%d" % lsb if width == 1 else "%d:%d" % (lsb + width - 1, lsb), fdesc)
            for fname, lsb, width, fdesc in fields)
        out += ["   * - 0x%03X" % offset, "     - %s" % name, "     - %s" % access,
                "     - 0x%08X" % reset, "     - %s. %s" % (desc, field_text)]
    out.append("")
    return out


def rst_doc():
    out = [".. %s" % BANNER, ""]
    out += rst_table(GLOBAL_REGS, "Global registers", "These sit at offset 0x0000.")
    out += rst_table(CHANNEL_REGS, "Channel registers",
                     "Channel c has its registers at 0x%04X + c * 0x%03X." % (CHANNEL_BASE, CHANNEL_STRIDE))
    title = "Frame-context words"
    out += [title, "~" * len(title), "",
            ".. list-table::", "   :header-rows: 1", "   :widths: 8 20 72", "",
            "   * - Word", "     - Name", "     - Content"]
    for index, (name, source, desc) in enumerate(CONTEXT_WORDS):
        out += ["   * - %d" % index, "     - %s" % name,
                "     - %s" % (desc if source is None else "Copy of %s" % source)]
    out.append("")
    return "\n".join(out)


def main():
    check()
    outputs = {
        ROOT / "sw/include/fj_regs.h": c_header(),
        ROOT / "rtl/pkg/fj_regs_pkg.sv": sv_package(),
        ROOT / "doc/registers.rst": rst_doc(),
    }
    for path, text in outputs.items():
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
