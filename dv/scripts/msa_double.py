#!/usr/bin/env python3
"""Double-precision model of the exposure merge and the temporal filter.

Decode is exact. The normalized short, the clip weight, the motion confidence, the short weight and the
merged value are real numbers computed from the same registers as the hardware, so the model gives the
merge that the integer arithmetic approximates. Triple frames add the second stage with the very short
exposure, and LED-flicker mitigation adds the flicker flags and clip floors of both stages. Split frames
decode each capture with its own black level, take c2 from the CLIP2 registers and have neither motion
nor flicker. The accuracy target compares the hardware against it
within 1 LSB or 2^-12 relative, whichever is larger. The temporal filter takes its gain from the same
rule and filters against the previous output without reference quantization, which gives the noise
reduction that the denoise figure is held to.

As a program it reads one scene (configuration, long, short and, for a triple frame, very-short codes) and
writes the expected merge as
hex of round(value * 256), one pixel per line after a 'WIDTH HEIGHT' header line.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

SEGMENTS = 16
KERNEL = np.array([[1.0, 2.0, 1.0], [2.0, 4.0, 2.0], [1.0, 2.0, 1.0]])

# register reset values of the pending set
RESET = {
    0x004: 0x0000_0000,
    0x020: 3840,
    0x024: 2160,
    0x028: 32,
    0x02C: 0,
    0x030: 0,
    0x034: 0x0800,
    0x038: 0,
    0x03C: 0,
    0x040: 0xE000,
    0x044: 0xF000,
    0x048: (4 << 16) | 1,
    0x070: 0,
    0x074: 0x8000,
    0x080: 0,
    0x084: 0,
    0x088: 0,
    0x08C: (256 << 16) | 64,
    0x090: 0,
    0x094: 0x1E00,
    0x098: (8 << 8) | 8,
    0x0A0: (270 << 16) | 480,
    0x0B0: (1 << 16) | (1 << 8) | 1,
    0x0C0: 8,
    0x0C4: 0x8000,
    0x0C8: 0x80_0000,
    0x0CC: 16,
    0x0B4: 0xE000,
    0x0B8: 0xF000,
    0x0BC: (4 << 16) | 1,
    0x0F0: 0,
    0x0F4: 0,
    0x0F8: 0,
    0x0FC: 0,
}
for _channel in range(4):
    RESET[0x050 + 4 * _channel] = 0
    RESET[0x060 + 4 * _channel] = 0
    RESET[0x0D0 + 4 * _channel] = 0
    RESET[0x0E0 + 4 * _channel] = 0
for _segment in range(SEGMENTS):
    RESET[0x100 + 8 * _segment] = 4 << 16
    RESET[0x104 + 8 * _segment] = 0
    RESET[0x180 + 8 * _segment] = 12 << 16
    RESET[0x184 + 8 * _segment] = 0
    RESET[0x200 + 8 * _segment] = 12 << 16
    RESET[0x204 + 8 * _segment] = 0


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Config:
    """A committed register set."""

    def __init__(self, registers=None):
        regs = dict(RESET)
        regs.update(registers or {})
        self.registers = regs
        ctrl = regs[0x004]
        self.enable = bool(ctrl & 1)
        self.linear = bool(ctrl >> 1 & 1)
        self.tnr_en = bool(ctrl >> 2 & 1)
        self.stats_en = bool(ctrl >> 3 & 1)
        self.motion = bool(ctrl >> 4 & 1)
        self.triple = bool(ctrl >> 5 & 1)
        self.lfm = bool(ctrl >> 6 & 1)
        self.split = bool(ctrl >> 7 & 1)
        self.width = regs[0x020] & 0xFFF
        self.height = regs[0x024] & 0xFFF
        self.stagger = regs[0x028] & 0x3F
        self.cfa_pattern = regs[0x030] & 1
        self.cfa_phase = regs[0x030] >> 1 & 3
        self.ratio = regs[0x034] & 0xFFFF
        self.black = [regs[0x038] & 0xFFFF, regs[0x038] >> 16 & 0xFFFF,
                      regs[0x03C] & 0xFFFF, regs[0x03C] >> 16 & 0xFFFF]
        self.clip_lo = regs[0x040] & 0xFFFF
        self.clip_hi = regs[0x044] & 0xFFFF
        self.clip_gain = regs[0x048] & 0xFFFF
        self.clip_shift = regs[0x048] >> 16 & 0x1F
        self.mot_a = [regs[0x050 + 4 * ch] & 0xFF_FFFF for ch in range(4)]
        self.mot_b = [regs[0x060 + 4 * ch] & 0xFFFF_FFFF for ch in range(4)]
        self.mot_offset = signed(regs[0x070], 12)
        self.mot_gain = regs[0x070] >> 16 & 0xFF
        self.mot_shift = regs[0x070] >> 24 & 0xF
        self.lean_level = regs[0x074] & 0xFFFF
        self.tnr_a = regs[0x080] & 0xFF_FFFF
        self.tnr_b = regs[0x084] & 0xFFFF_FFFF
        self.tnr_offset = signed(regs[0x088], 12)
        self.tnr_gain = regs[0x088] >> 16 & 0xFF
        self.tnr_shift = regs[0x088] >> 24 & 0xF
        self.k_min = regs[0x08C] & 0x1FF
        self.k_max = regs[0x08C] >> 16 & 0x1FF
        self.stagger_vs = regs[0x0C0] & 0xF
        self.ratio_vs = regs[0x0C4] & 0xFFFF
        self.lean_level2 = regs[0x0C8] & 0xFF_FFFF
        self.lfm_min = regs[0x0CC] & 0x3F
        self.mot2_a = [regs[0x0D0 + 4 * ch] & 0xFF_FFFF for ch in range(4)]
        self.mot2_b = [regs[0x0E0 + 4 * ch] & 0xFFFF_FFFF for ch in range(4)]
        self.clip2_lo = regs[0x0B4] & 0xFFFF
        self.clip2_hi = regs[0x0B8] & 0xFFFF
        self.clip2_gain = regs[0x0BC] & 0xFFFF
        self.clip2_shift = regs[0x0BC] >> 16 & 0x1F
        self.black_s = [regs[0x0F0] & 0xFFFF, regs[0x0F0] >> 16 & 0xFFFF,
                        regs[0x0F4] & 0xFFFF, regs[0x0F4] >> 16 & 0xFFFF]
        self.black_vs = [regs[0x0F8] & 0xFFFF, regs[0x0F8] >> 16 & 0xFFFF,
                         regs[0x0FC] & 0xFFFF, regs[0x0FC] >> 16 & 0xFFFF]
        nseg = regs[0x0B0]
        self.dec_nseg = min(max(nseg & 0x1F, 1), SEGMENTS)
        self.enc_nseg = min(max(nseg >> 8 & 0x1F, 1), SEGMENTS)
        self.ref_nseg = min(max(nseg >> 16 & 0x1F, 1), SEGMENTS)
        self.dec = [(regs[0x100 + 8 * i] & 0xFFF, regs[0x104 + 8 * i] & 0xFFFF, regs[0x100 + 8 * i] >> 16 & 0xF)
                    for i in range(SEGMENTS)]
        self.enc = [(regs[0x180 + 8 * i] & 0xFFF, regs[0x184 + 8 * i] & 0xFF_FFFF, regs[0x180 + 8 * i] >> 16 & 0x1F)
                    for i in range(SEGMENTS)]
        self.ref = [(regs[0x200 + 8 * i] & 0xFFFF, regs[0x204 + 8 * i] & 0xFFF_FFFF,
                     regs[0x200 + 8 * i] >> 16 & 0x1F) for i in range(SEGMENTS)]
        self._commit()

    def _commit(self):
        self.ratio = min(max(self.ratio, 0x0080), 0x8000)
        self.width = min(max(self.width, 8), 3840) & ~7
        self.height = min(max(self.height, 3), 4094)
        self.split = self.split and not self.linear
        self.triple = self.triple and not self.linear
        # a split frame has no stagger and clamps RATIO_VS alone
        if self.split:
            if self.triple:
                self.ratio_vs = min(max(self.ratio_vs, self.ratio), 0x8000)
            return
        self.stagger = min(max(self.stagger, 1), 32, self.height - 1)
        if self.triple:
            self.ratio_vs = min(max(self.ratio_vs, self.ratio), 0x8000)
            limit = min(32, self.height - 1) - self.stagger
            self.stagger_vs = min(max(self.stagger_vs, 1), 8, max(limit, 0))
            # no triple order fits, so the frame is committed as a dual frame
            if limit < 1:
                self.triple = False


def channels(cfg, height, width):
    rows = (np.arange(height)[:, None] & 1) ^ (cfg.cfa_phase >> 1 & 1)
    cols = (np.arange(width)[None, :] & 1) ^ (cfg.cfa_phase & 1)
    return (2 * rows + cols).astype(np.int64)


def black_levels(cfg, exposure):
    """Black level per channel of an exposure; split frames have one per capture."""
    if cfg.split and exposure == 1:
        return cfg.black_s
    if cfg.split and exposure == 2:
        return cfg.black_vs
    return cfg.black


def decode(cfg, codes, exposure=0):
    """Exact decode with black level; codes is a (height, width) integer array."""
    codes = np.asarray(codes, dtype=np.int64)
    segment = np.zeros(codes.shape, dtype=np.int64)
    for index in range(cfg.dec_nseg):
        segment = np.where(cfg.dec[index][0] <= codes, index, segment)
    start_code = np.array([s[0] for s in cfg.dec], dtype=np.int64)[segment]
    start_value = np.array([s[1] for s in cfg.dec], dtype=np.int64)[segment]
    shift = np.array([s[2] for s in cfg.dec], dtype=np.int64)[segment]
    value = np.minimum(start_value + (np.maximum(codes - start_code, 0) << shift), 0xFFFF)
    black = np.array(black_levels(cfg, exposure), dtype=np.int64)[channels(cfg, *codes.shape)]
    return np.maximum(value - black, 0)


def taps(image):
    """Same-colour 3x3 taps, shape (3, 3, height, width), mirrored without repeating the edge."""
    height, width = image.shape
    padded = np.pad(image, 2, mode="reflect")
    out = np.empty((3, 3, height, width), dtype=image.dtype)
    for i in range(3):
        for j in range(3):
            out[i, j] = padded[2 * i:2 * i + height, 2 * j:2 * j + width]
    return out


def ramp_weight(peak, low, high, gain, shift):
    ramp = np.minimum(256.0, (peak - low) * gain / 2.0 ** shift)
    return np.where(peak >= high, 256.0, np.where(peak <= low, 0.0, ramp))


def clip_weight(cfg, peak):
    return ramp_weight(peak, cfg.clip_lo, cfg.clip_hi, cfg.clip_gain, cfg.clip_shift)


def clip_weight2(cfg, peak):
    """c2: the CLIP2 registers in split frames, the shared ones otherwise."""
    if cfg.split:
        return ramp_weight(peak, cfg.clip2_lo, cfg.clip2_hi, cfg.clip2_gain, cfg.clip2_shift)
    return clip_weight(cfg, peak)


def confidence(cfg, diff, variance):
    """Motion confidence from the true logarithm; zero where the means agree or detection is off."""
    with np.errstate(divide="ignore"):
        z = 16.0 * (2.0 * np.log2(np.where(diff > 0, diff, 1.0)) - np.log2(np.maximum(variance, 1.0)))
    value = np.clip((z - cfg.mot_offset) * cfg.mot_gain / 2.0 ** cfg.mot_shift, 0.0, 63.0)
    return np.where(diff > 0, value, 0.0) if cfg.motion else np.zeros_like(diff)


def lean(clip, conf, up):
    raised = clip + (256.0 - clip) * conf / 64.0
    lowered = clip - clip * conf / 64.0
    return np.where(clip >= 256.0, 256.0, np.where(up, raised, lowered))


def merge(cfg, long_codes, short_codes, vshort_codes=None, linear=None, triple=None):
    """Real-valued merge of one frame; returns a dict of per-pixel arrays."""
    linear = cfg.linear if linear is None else linear
    triple = (cfg.triple and not linear) if triple is None else triple
    long_lin = decode(cfg, long_codes).astype(np.float64)
    long_taps = taps(long_lin)
    centre_long = long_lin
    zero = np.zeros_like(long_lin)
    result = {"long": centre_long}

    clip = clip_weight(cfg, long_taps.max(axis=(0, 1)))
    result["clip"] = clip

    if linear:
        for key in ("weight", "confidence", "flicker", "weight2", "confidence2", "flicker2", "combined"):
            result[key] = zero
        result["value"] = centre_long
        return result

    ratio = cfg.ratio / 128.0
    short_lin = decode(cfg, short_codes, 1).astype(np.float64)
    short_taps = taps(short_lin)
    short_norm = short_lin * ratio
    result["short"] = short_lin
    result["short_norm"] = short_norm

    # stage 1
    mean_long = np.tensordot(KERNEL, long_taps, axes=([0, 1], [0, 1])) / 16.0
    mean_short = np.tensordot(KERNEL, short_taps, axes=([0, 1], [0, 1])) / 16.0
    mean_short_norm = mean_short * ratio
    channel = channels(cfg, *long_lin.shape)
    variance = (np.array(cfg.mot_a, dtype=np.float64)[channel] / 256.0 * mean_long
                + np.array(cfg.mot_b, dtype=np.float64)[channel])
    conf = confidence(cfg, np.abs(mean_short_norm - mean_long), variance)
    flicker = cfg.lfm & (mean_short_norm < mean_long) & (conf >= max(cfg.lfm_min, 1))
    if cfg.split:
        conf = np.zeros_like(conf)
        flicker = np.zeros_like(flicker)
    weight = lean(clip, conf, (mean_long >= cfg.lean_level) & ~flicker)
    short_floor = np.where(flicker & (centre_long >= cfg.clip_hi), np.maximum(short_norm, cfg.clip_hi), short_norm)
    value = (1.0 - weight / 256.0) * centre_long + (weight / 256.0) * short_floor
    result.update(confidence=conf, flicker=flicker, weight=weight, stage1=value,
                  floor1=flicker & (centre_long >= cfg.clip_hi))

    if not triple:
        for key in ("weight2", "confidence2"):
            result[key] = zero
        result["flicker2"] = np.zeros_like(flicker)
        result["combined"] = weight
        result["value"] = value
        return result

    # stage 2
    ratio_vs = cfg.ratio_vs / 128.0
    vshort_lin = decode(cfg, vshort_codes, 2).astype(np.float64)
    vshort_taps = taps(vshort_lin)
    vshort_norm = vshort_lin * ratio_vs
    clip2 = clip_weight2(cfg, short_taps.max(axis=(0, 1)))
    mean_vshort_norm = np.tensordot(KERNEL, vshort_taps, axes=([0, 1], [0, 1])) / 16.0 * ratio_vs
    variance2 = (np.array(cfg.mot2_a, dtype=np.float64)[channel] / 256.0 * mean_short_norm
                 + np.array(cfg.mot2_b, dtype=np.float64)[channel])
    conf2 = confidence(cfg, np.abs(mean_vshort_norm - mean_short_norm), variance2)
    flicker2 = cfg.lfm & (mean_vshort_norm < mean_short_norm) & (conf2 >= max(cfg.lfm_min, 1))
    if cfg.split:
        conf2 = np.zeros_like(conf2)
        flicker2 = np.zeros_like(flicker2)
    weight2 = lean(clip2, conf2, (mean_short_norm >= cfg.lean_level2) & ~flicker2)
    weight2 = np.where(weight == 0.0, 0.0, weight2)
    floor2 = flicker2 & (short_lin >= cfg.clip_hi)
    vshort_floor = np.where(floor2, np.maximum(vshort_norm, cfg.clip_hi * ratio), vshort_norm)
    result.update(vshort=vshort_lin, vshort_norm=vshort_norm, clip2=clip2, confidence2=conf2, flicker2=flicker2,
                  weight2=weight2, floor2=floor2)
    result["combined"] = 256.0 - (256.0 - weight) * (256.0 - weight2) / 256.0
    result["value"] = (1.0 - weight2 / 256.0) * value + (weight2 / 256.0) * vshort_floor
    return result


def tnr_gain(cfg, current, previous):
    """Filter gain k as a fraction, from the same rule as the hardware with a true logarithm."""
    current = np.asarray(current, dtype=np.float64)
    previous = np.asarray(previous, dtype=np.float64)
    diff = np.abs(current - previous)
    variance = np.maximum(cfg.tnr_a / 256.0 * previous + cfg.tnr_b, 1.0)
    with np.errstate(divide="ignore"):
        z = 16.0 * (2.0 * np.log2(np.where(diff > 0, diff, 1.0)) - np.log2(variance))
    gain = (z - cfg.tnr_offset) * cfg.tnr_gain / 2.0 ** cfg.tnr_shift
    gain = np.where(diff > 0, gain, -np.inf)
    return np.minimum(np.minimum(np.maximum(gain, cfg.k_min), cfg.k_max), 256) / 256.0


def tnr(cfg, current, previous):
    """One filtered frame in double precision; the reference is the previous output, unquantized."""
    k = tnr_gain(cfg, current, previous)
    return (1.0 - k) * np.asarray(previous, dtype=np.float64) + k * np.asarray(current, dtype=np.float64)


def tnr_sequence(cfg, values):
    """Outputs of a sequence of merged frames; the first frame has no reference and passes unfiltered."""
    outputs = [np.asarray(values[0], dtype=np.float64)]
    for value in values[1:]:
        outputs.append(tnr(cfg, value, outputs[-1]))
    return outputs


def residual_ratio(k):
    """Steady-state noise of a recursive filter of constant gain k relative to its input."""
    return np.sqrt(k / (2.0 - k))


def denoise_residual(first, last, clean):
    """Noise left in the last output relative to the unfiltered first output, both against the clean merge."""
    clean = np.asarray(clean, dtype=np.float64)
    return float(np.std(np.asarray(last, dtype=np.float64) - clean) /
                 np.std(np.asarray(first, dtype=np.float64) - clean))


def quantize(value):
    """The expected-file form: round(value * 256)."""
    return np.floor(np.asarray(value) * 256.0 + 0.5).astype(np.int64)


def within_bound(hardware, expected_q8):
    """True where an integer output is within 1 LSB or 2^-12 relative of the double model."""
    hardware = np.asarray(hardware, dtype=np.int64)
    expected_q8 = np.asarray(expected_q8, dtype=np.int64)
    limit = np.maximum(256.0, expected_q8 / 4096.0)
    return np.abs(hardware * 256 - expected_q8) <= limit


def read_config(path):
    registers = {}
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        words = text.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) != 2:
            raise ValueError(f"{path}:{number}: expected '0xOFFSET 0xVALUE'")
        registers[int(words[0], 16)] = int(words[1], 16)
    return Config(registers)


def write_config(path, registers):
    with open(path, "w") as handle:
        for offset in sorted(registers):
            handle.write(f"0x{offset:03X} 0x{registers[offset]:08X}\n")


def read_hex(path):
    lines = Path(path).read_text().split()
    width, height = int(lines[0]), int(lines[1])
    values = np.array([int(word, 16) for word in lines[2:]], dtype=np.int64)
    if values.size != width * height:
        raise ValueError(f"{path}: {values.size} values for {width}x{height}")
    return values.reshape(height, width)


def write_hex(path, values, digits):
    values = np.asarray(values, dtype=np.int64)
    height, width = values.shape
    body = "\n".join(f"{v:0{digits}X}" for v in values.ravel())
    Path(path).write_text(f"{width} {height}\n{body}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("config", help="register file, '0xOFFSET 0xVALUE' per line")
    parser.add_argument("long", help="long codes")
    parser.add_argument("short", help="short codes")
    parser.add_argument("vshort", nargs="?", help="very-short codes of a triple frame")
    parser.add_argument("-o", "--output", required=True, help="expected merge, hex of round(value * 256)")
    args = parser.parse_args()

    cfg = read_config(args.config)
    long_codes = read_hex(args.long)
    short_codes = read_hex(args.short)
    vshort_codes = read_hex(args.vshort) if args.vshort else None
    if cfg.triple and vshort_codes is None:
        print("a triple frame needs the very-short codes", file=sys.stderr)
        return 1
    shapes = [codes.shape for codes in (long_codes, short_codes, vshort_codes) if codes is not None]
    if any(shape != (cfg.height, cfg.width) for shape in shapes):
        print(f"frame size differs from the configuration ({cfg.width}x{cfg.height})", file=sys.stderr)
        return 1
    write_hex(args.output, quantize(merge(cfg, long_codes, short_codes, vshort_codes)["value"]), 8)
    return 0


if __name__ == "__main__":
    sys.exit(main())
