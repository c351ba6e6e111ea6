#!/usr/bin/env python3
"""Write the test scenes of the merge: sensor codes, configuration and the double-precision expectation.

Each scene NAME gets four files in the output folder:

  NAME.cfg          register writes, '0xOFFSET 0xVALUE' per line, in address order
  NAME.long.hex     long codes, a 'WIDTH HEIGHT' line, then one 3-digit hex code per line, row-major
  NAME.short.hex    short codes, same layout
  NAME.expect.hex   merge of the double model, same header, then round(value * 256) as 8-digit hex

scenes.txt lists one scene per line as 'NAME KIND RATIO WIDTH HEIGHT'. KIND is static (noise-free and
still, where the accuracy target applies), moving (noise-free, an edge moves between the exposures) or
noisy (Poisson-Gaussian noise; frames of one noisy sequence share a stem and differ in the suffix
_fNN, and the stem with _clean is the same scene without noise).

The triple folder holds the scenes of three exposures in the same layout, with NAME.vshort.hex for the
very-short codes. Its scenes.txt reads 'NAME KIND RATIO RATIO_VS WIDTH HEIGHT', where the ratios are the
real long to short and long to very-short ratios. An LED sequence (KIND led) adds NAME.led.hex with a
mask per pixel: bit 0 an interior pixel of an LED disc that the long exposure saw lit, bit 1 a one-pixel
LED, bit 2 a same-colour neighbour of a one-pixel LED, bit 3 a pixel of the low-duty LED and its ring.

The split folder holds split-pixel scenes in the layout of the triple folder, with very-short codes
written for split dual scenes too (a split dual frame does not send them). The three captures are taken
from one radiance: the high gain clips at its largest code, the low gain at its full well, well below
its largest code, and the small photodiode has a sensitivity of its own. Each capture has its own
pedestal per channel, and noisy scenes draw Poisson-Gaussian noise per capture. Moving edges and PWM
sources are seen alike by every capture of a row, because the captures are simultaneous. Its scenes.txt
reads as that of the triple folder, with KIND static, moving, led or noisy.

The denoise folder holds a static noisy sequence for the temporal filter. frame_00.hex to frame_15.hex
hold the codes of each frame and clean.hex those of the same scene without noise, with the header line
above and then one 6-digit hex word per pixel, the short code in bits 23:12 and the long code in bits
11:0. registers.txt holds the register writes in the layout of NAME.cfg, and README the scene's line
in the layout of scenes.txt. The scene stays below the clip ramp with motion detection off, so the
merge passes the long pixel through and the clean merge equals the noise-free linear value exactly.

The mc_denoise folder holds the same kind of sequence for motion compensation: frame n shows the scene
moved by n times the vector in MC_VEC, so that every reference position holds the same scene point as
its output pixel. frame_NN.hex and clean_NN.hex hold the noisy and the noise-free codes of each frame,
registers.txt sets CTRL.MC, MC_VEC and REF_BASE_B, and README reads 'mc_denoise noisy RATIO WIDTH
HEIGHT DX DY'.

Everything is drawn from fixed seeds, so two runs write identical files.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import msa_double  # noqa: E402

# sensor: 12-bit companded output of a 16-bit linear pixel, pedestal per channel
DEC_SEGMENTS = [(0, 0, 0), (1024, 1024, 1), (1536, 2048, 2), (2048, 4096, 3), (2560, 8192, 4),
                (3072, 16384, 5), (3584, 32768, 6)]
PEDESTAL = (64, 60, 68, 72)
ELECTRONS_PER_LSB = 0.625
READ_NOISE_LSB = 4.0
CHANNEL_GAIN = (0.8, 1.0, 1.0, 0.7)
SENSOR_MAX = 0xFFFF

# noise model in long LSB, sigma^2 = a x + b
NOISE_A = 1.0 / ELECTRONS_PER_LSB
NOISE_B = READ_NOISE_LSB ** 2

# motion: MOT_OFFSET puts the onset near three sigma of the mean difference, and m reaches 63 near six
MOT_OFFSET = 5
MOT_GAIN = 2
MOT_SHIFT = 0

RATIOS = {1: 0x0080, 8: 0x0400, 16: 0x0800, 64: 0x2000, 256: 0x8000}
REF_BASE = 0x0010_0000


def enc_segments():
    """Companion output curve: 24-bit linear to 12 bits, one octave per 256 codes."""
    segments = [(0, 0, 0)]
    for k in range(1, 15):
        segments.append((256 * k, 128 << k, k - 1))
    segments.append((256 * 15, 128 << 15, 16))
    return segments


def ref_segments():
    """Reference curve: 24.4 linear to 16 bits with the step at most a quarter of sigma.

    Octave segments from 64 LSB, and two-octave segments at the top so that the last code reaches
    the full 28-bit range."""
    segments = [(0, 0, 0)]
    start_value = 64 * 16
    code = start_value
    for factor in [2] * 12 + [4] * 3:
        sigma16 = 16.0 * np.sqrt(NOISE_A * (start_value / 16.0) + NOISE_B)
        shift = int(np.floor(np.log2(sigma16 / 4.0)))
        segments.append((code, start_value, shift))
        code += (start_value * factor - start_value) >> shift
        start_value *= factor
    return segments


def check_ref_segments(segments):
    # every step at most sigma / 4, every code within 16 bits, and the top code beyond 28 bits
    code, value, shift = segments[-1]
    if value + ((0xFFFF - code) << shift) < (1 << 28) - 1:
        raise SystemExit("reference curve ends below the 28-bit range")
    for index, (code, value, shift) in enumerate(segments):
        sigma16 = 16.0 * np.sqrt(NOISE_A * (value / 16.0) + NOISE_B)
        if (1 << shift) > sigma16 / 4.0:
            raise SystemExit(f"reference segment {index}: step {1 << shift} above sigma/4")
        if code > 0xFFFF:
            raise SystemExit(f"reference segment {index}: start code {code} beyond 16 bits")


def registers(width, height, ratio, motion=True, tnr=False, phase=0, pattern=0, clip=(0xE000, 0xF000, 1, 4)):
    regs = {
        0x004: 1 | (1 << 3) | (int(motion) << 4) | (int(tnr) << 2),
        0x020: width,
        0x024: height,
        0x028: min(32, height - 1),
        0x030: pattern | (phase << 1),
        0x034: RATIOS[ratio],
        0x038: PEDESTAL[0] | PEDESTAL[1] << 16,
        0x03C: PEDESTAL[2] | PEDESTAL[3] << 16,
        0x040: clip[0],
        0x044: clip[1],
        0x048: (clip[3] << 16) | clip[2],
        0x070: (MOT_OFFSET & 0xFFF) | MOT_GAIN << 16 | MOT_SHIFT << 24,
        0x074: 0x8000,
        0x080: int(round(NOISE_A * 256)),
        0x084: int(round(NOISE_B)),
        0x088: (MOT_OFFSET & 0xFFF) | MOT_GAIN << 16 | MOT_SHIFT << 24,
        0x08C: (64 << 16) | 64,
        0x090: REF_BASE,
        0x094: -(-2 * width // 256) * 256,
        0x0A0: (max(1, height // 8) << 16) | max(1, width // 8),
    }

    # noise model of the mean difference, programmed per channel for the real ratio
    real_ratio = RATIOS[ratio] / 128.0
    for channel in range(4):
        regs[0x050 + 4 * channel] = int(round((1 + real_ratio) * NOISE_A * 256))
        regs[0x060 + 4 * channel] = int(round((1 + real_ratio ** 2) * NOISE_B))

    tables = ((0x100, DEC_SEGMENTS, 0), (0x180, enc_segments(), 8), (0x200, ref_segments(), 16))
    nseg = 0
    for base, segments, field in tables:
        nseg |= len(segments) << field
        for index in range(16):
            code, value, shift = segments[index] if index < len(segments) else segments[-1]
            regs[base + 8 * index] = code | shift << 16
            regs[base + 8 * index + 4] = value
    regs[0x0B0] = nseg
    return regs


def compand(cfg, linear16):
    """The sensor's 12-bit code of a 16-bit linear value, rounded to the nearest step."""
    value = np.asarray(linear16, dtype=np.int64)
    segment = np.zeros(value.shape, dtype=np.int64)
    for index in range(cfg.dec_nseg):
        segment = np.where(cfg.dec[index][1] <= value, index, segment)
    start_code = np.array([s[0] for s in cfg.dec], dtype=np.int64)[segment]
    start_value = np.array([s[1] for s in cfg.dec], dtype=np.int64)[segment]
    shift = np.array([s[2] for s in cfg.dec], dtype=np.int64)[segment]
    half = np.where(shift > 0, 1 << np.maximum(shift - 1, 0), 0)
    return np.minimum(start_code + ((value - start_value + half) >> shift), 0xFFF)


def expose(cfg, radiance, ratio, rng=None):
    """Codes of one exposure; radiance is in long LSB above black, per pixel."""
    height, width = radiance.shape
    channel = msa_double.channels(cfg, height, width)
    gain = np.array(CHANNEL_GAIN)[channel]
    signal = np.maximum(radiance * gain / ratio, 0.0)
    if rng is not None:
        electrons = rng.poisson(signal * ELECTRONS_PER_LSB)
        signal = electrons / ELECTRONS_PER_LSB + rng.normal(0.0, READ_NOISE_LSB, signal.shape)
    pedestal = np.array(PEDESTAL)[channel]
    linear16 = np.clip(np.floor(signal + pedestal + 0.5), 0, SENSOR_MAX)
    return compand(cfg, linear16)


def smooth_disc(height, width, row, col, radius, peak):
    rows, cols = np.mgrid[0:height, 0:width]
    distance = np.hypot(rows - row, cols - col)
    return peak / (1.0 + np.exp((distance - radius) / 1.5))


class Writer:
    def __init__(self, folder):
        self.folder = Path(folder)
        self.folder.mkdir(parents=True, exist_ok=True)
        self.manifest = []

    def scene(self, name, kind, ratio, regs, long_radiance, short_radiance=None, rng=None):
        cfg = msa_double.Config(regs)
        short_radiance = long_radiance if short_radiance is None else short_radiance
        long_codes = expose(cfg, long_radiance, 1.0, rng)
        short_codes = expose(cfg, short_radiance, RATIOS[ratio] / 128.0, rng)
        expected = msa_double.quantize(msa_double.merge(cfg, long_codes, short_codes)["value"])

        msa_double.write_config(self.folder / f"{name}.cfg", regs)
        msa_double.write_hex(self.folder / f"{name}.long.hex", long_codes, 3)
        msa_double.write_hex(self.folder / f"{name}.short.hex", short_codes, 3)
        msa_double.write_hex(self.folder / f"{name}.expect.hex", expected, 8)
        self.manifest.append(f"{name} {kind} {ratio} {cfg.width} {cfg.height}")

    def triple(self, name, kind, regs, radiance, mask=None, rng=None):
        """radiance holds the long, short and very-short radiance, each in long LSB."""
        cfg = msa_double.Config(regs)
        ratios = (1.0, cfg.ratio / 128.0, cfg.ratio_vs / 128.0)
        codes = [expose(cfg, image, ratio, rng) for image, ratio in zip(radiance, ratios)]
        expected = msa_double.quantize(msa_double.merge(cfg, *codes)["value"])

        msa_double.write_config(self.folder / f"{name}.cfg", regs)
        for suffix, image in zip(("long", "short", "vshort"), codes):
            msa_double.write_hex(self.folder / f"{name}.{suffix}.hex", image, 3)
        msa_double.write_hex(self.folder / f"{name}.expect.hex", expected, 8)
        if mask is not None:
            msa_double.write_hex(self.folder / f"{name}.led.hex", mask, 1)
        self.manifest.append(f"{name} {kind} {ratios[1]:g} {ratios[2]:g} {cfg.width} {cfg.height}")
        return codes

    def split(self, name, kind, regs, radiance, rng=None):
        """One radiance in high-gain LSB, seen by every capture at once."""
        cfg = msa_double.Config(regs)
        codes = split_captures(cfg, radiance, rng)
        expected = msa_double.quantize(msa_double.merge(cfg, *codes)["value"])

        msa_double.write_config(self.folder / f"{name}.cfg", regs)
        for suffix, image in zip(("long", "short", "vshort"), codes):
            msa_double.write_hex(self.folder / f"{name}.{suffix}.hex", image, 3)
        msa_double.write_hex(self.folder / f"{name}.expect.hex", expected, 8)
        self.manifest.append(f"{name} {kind} {cfg.ratio / 128.0:g} {cfg.ratio_vs / 128.0:g} {cfg.width} {cfg.height}")
        return codes

    def close(self):
        (self.folder / "scenes.txt").write_text("\n".join(self.manifest) + "\n")


def ramp(width, height, low, high, axis, log):
    position = np.linspace(0.0, 1.0, width if axis == 1 else height)
    line = low * (high / low) ** position if log else low + (high - low) * position
    return np.tile(line, (height, 1)) if axis == 1 else np.tile(line[:, None], (1, width))


def discs(height, width, rng, peaks):
    image = ramp(width, height, 1500.0, 9000.0, 1, False)
    for peak in peaks:
        row = rng.uniform(0, height)
        col = rng.uniform(0, width)
        radius = rng.uniform(3.0, min(height, width) / 5.0)
        image = image + smooth_disc(height, width, row, col, radius, peak)
    return image


def border_region(height, width, peak):
    rows, cols = np.mgrid[0:height, 0:width]
    image = 3000.0 + 200.0 * rows + 50.0 * cols
    image = np.where((rows < height // 4) & (cols < width // 5), peak, image)
    image = np.where(cols >= width - 3, peak, image)
    image = np.where((rows >= height - 2) & (cols >= width // 2) & (cols < width // 2 + 6), peak, image)
    return image


def moving_edges(height, width, shift):
    """A bright bar on a dark half and a dark bar on a bright half, moved by shift between exposures."""
    def frame(offset):
        cols = np.arange(width)[None, :] + np.zeros((height, 1))
        image = np.where(cols < width // 2, 2000.0, 45000.0)
        left = (cols >= width // 8 + offset) & (cols < width // 8 + width // 8 + offset)
        right = (cols >= 5 * width // 8 + offset) & (cols < 5 * width // 8 + width // 8 + offset)
        image = np.where(left, 20000.0, image)
        image = np.where(right, 5000.0, image)
        rows = np.arange(height)[:, None] + np.zeros((1, width))
        image = np.where((rows >= height // 2 + offset // 2) & (cols >= 3 * width // 8) & (cols < width // 2),
                         300000.0, image)
        return image
    return frame(0), frame(shift)


def noisy_scene(height, width):
    image = ramp(width, height, 50.0, 50000.0, 1, True)
    rows = np.arange(height)[:, None] + np.zeros((1, width))
    return np.where(rows < height // 4, 400.0, np.where(rows >= 3 * height // 4, 12000.0, image))


# temporal filter scene, cut in height only to save run time
DENOISE_WIDTH = 3840
DENOISE_HEIGHT = 40
DENOISE_FRAMES = 16
DENOISE_RATIO = 16
DENOISE_K = 64


def denoise_radiance(cfg, height, width):
    """Log ramp with a row ripple, snapped so that every noise-free pixel is an exact decode step."""
    cols = np.arange(width)[None, :]
    rows = np.arange(height)[:, None]
    level = 200.0 * 30.0 ** (cols / (width - 1)) * (1.0 + 0.35 * np.sin(2.0 * np.pi * rows / 16.0))
    channel = msa_double.channels(cfg, height, width)
    pedestal = np.array(PEDESTAL)[channel]
    codes = compand(cfg, np.floor(level + pedestal + 0.5))
    signal = msa_double.decode(cfg, codes).astype(np.float64)
    return signal / np.array(CHANNEL_GAIN)[channel], signal


def write_denoise(folder):
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(20240919)
    regs = registers(DENOISE_WIDTH, DENOISE_HEIGHT, DENOISE_RATIO, motion=False, tnr=True)
    cfg = msa_double.Config(regs)
    if (cfg.k_min, cfg.k_max) != (DENOISE_K, DENOISE_K) or cfg.stagger != 32 or cfg.ref_nseg != 16:
        raise SystemExit("denoise registers do not hold K = 64, STAGGER 32 and a 16-segment reference curve")
    check_ref_segments(ref_segments())
    radiance, signal = denoise_radiance(cfg, DENOISE_HEIGHT, DENOISE_WIDTH)
    ratio = RATIOS[DENOISE_RATIO] / 128.0

    # noise-free scene
    clean_long = expose(cfg, radiance, 1.0)
    clean_short = expose(cfg, radiance, ratio)
    clean = msa_double.merge(cfg, clean_long, clean_short)["value"]
    if not np.array_equal(clean, signal) or signal.max() >= cfg.clip_lo:
        raise SystemExit("denoise scene: the clean merge is not the noise-free linear value")
    msa_double.write_config(folder / "registers.txt", regs)
    msa_double.write_hex(folder / "clean.hex", clean_short << 12 | clean_long, 6)

    # noisy frames
    merged = []
    for frame in range(DENOISE_FRAMES):
        long_codes = expose(cfg, radiance, 1.0, rng)
        short_codes = expose(cfg, radiance, ratio, rng)
        msa_double.write_hex(folder / f"frame_{frame:02d}.hex", short_codes << 12 | long_codes, 6)
        merged.append(msa_double.merge(cfg, long_codes, short_codes)["value"])
    (folder / "README").write_text(f"denoise noisy {DENOISE_RATIO} {cfg.width} {cfg.height}\n")

    # input noise and the double-precision figure
    model_sigma = np.sqrt(cfg.tnr_a / 256.0 * signal + cfg.tnr_b)
    outputs = msa_double.tnr_sequence(cfg, merged)
    residual = msa_double.denoise_residual(outputs[0], outputs[-1], clean)
    expected = msa_double.residual_ratio(DENOISE_K / 256.0)
    print(f"denoise: {cfg.width}x{cfg.height}, stagger {cfg.stagger}, {DENOISE_FRAMES} frames, k = {DENOISE_K}/256")
    print(f"denoise: scene from {signal.min():.0f} to {signal.max():.0f} LSB, noise model sigma "
          f"{model_sigma.min():.1f} to {model_sigma.max():.1f} LSB")
    print(f"denoise: input noise sigma {np.std(merged[0] - clean):.2f} LSB linear (rms over the frame)")
    print(f"denoise: double model residual {residual:.4f}, sqrt(k / (2 - k)) = {expected:.4f}, "
          f"ratio {residual / expected:.4f}")


# the denoise scene translated by a whole vector every frame, filtered with CTRL.MC
MC_DENOISE_WIDTH = 1920
MC_DENOISE_HEIGHT = 64
MC_DENOISE_VECTOR = (3, -1)
MC_REF_BASE_B = 0x0020_0000


def mc_vector_field(dx, dy):
    return (dx & 0x1FF) | (dy & 0x7F) << 16


def mc_history_region(width, height, dx, dy, frames):
    """Rows and columns of the last frame whose reference positions stay inside every earlier frame."""
    span_x, span_y = 2 * dx * (frames - 1), 2 * dy * (frames - 1)
    rows = slice(max(0, -span_y), min(height, height - span_y))
    cols = slice(max(0, -span_x), min(width, width - span_x))
    return rows, cols


def mc_tnr_sequence(cfg, values, dx, dy, compensate):
    """Double-precision outputs with prev taken at (x + 2 DX, y + 2 DY), or in place without MC.

    A pixel without a reference position passes unfiltered."""
    outputs = [np.asarray(values[0], dtype=np.float64)]
    height, width = outputs[0].shape
    sx, sy = (2 * dx, 2 * dy) if compensate else (0, 0)
    rows = np.arange(height)[:, None] + sy + np.zeros((1, width), dtype=np.int64)
    cols = np.arange(width)[None, :] + sx + np.zeros((height, 1), dtype=np.int64)
    inside = (rows >= 0) & (rows < height) & (cols >= 0) & (cols < width)
    for value in values[1:]:
        value = np.asarray(value, dtype=np.float64)
        previous = outputs[-1][np.clip(rows, 0, height - 1), np.clip(cols, 0, width - 1)]
        outputs.append(np.where(inside, msa_double.tnr(cfg, value, previous), value))
    return outputs


def write_mc_denoise(folder):
    """Frame n shows the scene at (x + 2 DX n, y + 2 DY n), so that the reference pixel that the vector
    points to holds the same scene point. The scene is drawn on a canvas large enough for all frames."""
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(20261222)
    width, height, frames = MC_DENOISE_WIDTH, MC_DENOISE_HEIGHT, DENOISE_FRAMES
    dx, dy = MC_DENOISE_VECTOR
    regs = registers(width, height, DENOISE_RATIO, motion=False, tnr=True)
    regs[0x004] |= 1 << 9
    regs[0x09C] = MC_REF_BASE_B
    regs[0x0A4] = mc_vector_field(dx, dy)
    cfg = msa_double.Config(regs)
    if (cfg.k_min, cfg.k_max) != (DENOISE_K, DENOISE_K) or cfg.stagger != 32:
        raise SystemExit("MC denoise registers do not hold K = 64 and STAGGER 32")
    if MC_REF_BASE_B < REF_BASE + height * regs[0x094]:
        raise SystemExit("MC denoise: the two reference buffers overlap")
    span_x, span_y = 2 * abs(dx) * (frames - 1), 2 * abs(dy) * (frames - 1)
    if span_x >= width or span_y >= height:
        raise SystemExit("MC denoise: no pixel keeps its history inside the frame")

    # canvas, with the first frame at canvas row top and column left
    radiance, signal = denoise_radiance(cfg, height + span_y, width + span_x)
    top = span_y if dy < 0 else 0
    left = span_x if dx < 0 else 0
    ratio = RATIOS[DENOISE_RATIO] / 128.0

    def window(image, frame):
        row = top + 2 * dy * frame
        col = left + 2 * dx * frame
        return image[row:row + height, col:col + width]

    merged = []
    cleans = []
    for frame in range(frames):
        frame_radiance = window(radiance, frame)
        clean_long = expose(cfg, frame_radiance, 1.0)
        clean_short = expose(cfg, frame_radiance, ratio)
        clean = msa_double.merge(cfg, clean_long, clean_short)["value"]
        if not np.array_equal(clean, window(signal, frame)) or signal.max() >= cfg.clip_lo:
            raise SystemExit(f"MC denoise frame {frame}: the clean merge is not the noise-free linear value")
        long_codes = expose(cfg, frame_radiance, 1.0, rng)
        short_codes = expose(cfg, frame_radiance, ratio, rng)
        msa_double.write_hex(folder / f"frame_{frame:02d}.hex", short_codes << 12 | long_codes, 6)
        msa_double.write_hex(folder / f"clean_{frame:02d}.hex", clean_short << 12 | clean_long, 6)
        merged.append(msa_double.merge(cfg, long_codes, short_codes)["value"])
        cleans.append(clean)
    msa_double.write_config(folder / "registers.txt", regs)
    (folder / "README").write_text(f"mc_denoise noisy {DENOISE_RATIO} {width} {height} {dx} {dy}\n")

    # residual over the pixels with a full history, against the same scene points in the first frame
    rows, cols = mc_history_region(width, height, dx, dy, frames)
    first_rows = slice(rows.start + 2 * dy * (frames - 1), rows.stop + 2 * dy * (frames - 1))
    first_cols = slice(cols.start + 2 * dx * (frames - 1), cols.stop + 2 * dx * (frames - 1))
    expected = msa_double.residual_ratio(DENOISE_K / 256.0)
    first_noise = np.std((merged[0] - cleans[0])[first_rows, first_cols])
    print(f"mc denoise: {width}x{height}, vector DX {dx} DY {dy}, {frames} frames, k = {DENOISE_K}/256, "
          f"rows {rows.start} to {rows.stop - 1} and columns {cols.start} to {cols.stop - 1} measured")
    for compensate in (True, False):
        outputs = mc_tnr_sequence(cfg, merged, dx, dy, compensate)
        residual = np.std((outputs[-1] - cleans[-1])[rows, cols]) / first_noise
        print(f"mc denoise: double model with MC {'set' if compensate else 'clear'}, residual {residual:.4f}, "
              f"sqrt(k / (2 - k)) = {expected:.4f}, ratio {residual / expected:.4f}")


def triple_registers(width, height, ratio, ratio_vs, lfm=False, motion=True, clip=(0xE000, 0xF000, 1, 4),
                     lean_level=0x8000):
    regs = registers(width, height, ratio, motion=motion, clip=clip)
    stagger_vs = min(8, max(1, (height - 1) // 4))
    regs[0x004] |= 1 << 5 | int(lfm) << 6
    regs[0x028] = min(24, height - 1 - stagger_vs)
    regs[0x074] = lean_level
    regs[0x0C0] = stagger_vs
    regs[0x0C4] = RATIOS[ratio_vs]

    # second noise model: the very-short mean against the normalized short mean, in long LSB
    real_ratio = RATIOS[ratio] / 128.0
    real_ratio_vs = RATIOS[ratio_vs] / 128.0
    for channel in range(4):
        regs[0x0D0 + 4 * channel] = int(round((real_ratio + real_ratio_vs) * NOISE_A * 256))
        regs[0x0E0 + 4 * channel] = int(round((real_ratio ** 2 + real_ratio_vs ** 2) * NOISE_B))
    return regs


def clipped_borders(height, width, peak_long, peak_short):
    """Blocks that clip the long alone and blocks that clip the short too, each touching a border."""
    rows, cols = np.mgrid[0:height, 0:width]
    image = 2500.0 + 150.0 * rows + 40.0 * cols
    image = np.where((rows < height // 4) & (cols < width // 6), peak_long, image)
    image = np.where((rows >= height // 3) & (rows < height // 2) & (cols >= width - 3), peak_short, image)
    image = np.where((rows >= height - 2) & (cols >= width // 3) & (cols < width // 3 + 7), peak_long, image)
    image = np.where((rows < 2) & (cols >= width // 2) & (cols < width // 2 + 9), peak_short, image)
    image = np.where((cols < 3) & (rows >= height // 2) & (rows < height // 2 + 5), peak_short, image)
    image = np.where((cols >= width - 4) & (rows >= height - 6), peak_long, image)
    return image


def border_discs(height, width, peak_long, peak_short):
    """Discs centred on each border, one clipping the long alone and one clipping the short as well."""
    image = ramp(width, height, 1500.0, 9000.0, 1, False)
    centres = ((0, width // 3), (height - 1, 2 * width // 3), (height // 2, 0), (height // 3, width - 1),
               (0, 5 * width // 6), (height - 1, width // 6), (4 * height // 5, 0), (3 * height // 4, width - 1))
    for index, (row, col) in enumerate(centres):
        peak = peak_long if index < 4 else peak_short
        image = image + smooth_disc(height, width, row, col, 5.0, peak)
    return image


def moving_three(height, width, shift):
    """The moving edges of the dual scenes, moved again by shift into the very short."""
    long_image, short_image = moving_edges(height, width, shift)
    return long_image, short_image, moving_edges(height, width, 2 * shift)[1]


# LED timing in units of the long exposure: the long, short and very-short windows follow each other
FRAME_PERIOD = 16.37


def windows(ratio, ratio_vs):
    short_start = 1.0
    vshort_start = short_start + 1.0 / ratio
    return ((0.0, 1.0), (short_start, 1.0 / ratio), (vshort_start, 1.0 / ratio_vs))


def lit_fraction(start, length, period, duty, phase):
    """Fraction of the window [start, start + length) in which a PWM source of the phase is on."""
    times = start + length * (np.arange(4096) + 0.5) / 4096.0
    return float(np.mean(np.mod(times - phase, period) < duty * period))


class Led:
    def __init__(self, row, col, radius, level, period, duty, phase):
        self.row, self.col, self.radius = row, col, radius
        self.level, self.period, self.duty, self.phase = level, period, duty, phase

    def area(self, height, width):
        rows, cols = np.mgrid[0:height, 0:width]
        if self.radius == 0:
            return (rows == self.row) & (cols == self.col)
        return np.hypot(rows - self.row, cols - self.col) <= self.radius

    def interior(self, height, width):
        rows, cols = np.mgrid[0:height, 0:width]
        return np.hypot(rows - self.row, cols - self.col) + 2.0 * np.sqrt(2.0) <= self.radius

    def fractions(self, frame, ratio, ratio_vs, phase=None):
        phase = self.phase + frame * FRAME_PERIOD if phase is None else phase
        return [lit_fraction(start, length, self.period, self.duty, phase)
                for start, length in windows(ratio, ratio_vs)]


def led_sequence(out, stem, regs, background, leds, frames, phases=None, low_duty=False):
    """Frames of PWM sources over a static background; each exposure sees the window average."""
    cfg = msa_double.Config(regs)
    height, width = background.shape
    ratio, ratio_vs = cfg.ratio / 128.0, cfg.ratio_vs / 128.0
    mask = np.zeros((height, width), dtype=np.int64)
    for led in leds:
        if led.radius == 0:
            mask |= np.where(led.area(height, width), 2, 0)
            for dr in (-2, 0, 2):
                for dc in (-2, 0, 2):
                    if (dr, dc) != (0, 0):
                        mask[led.row + dr, led.col + dc] |= 4
        else:
            mask |= np.where(led.interior(height, width), 1, 0)
        if low_duty:
            ring = Led(led.row, led.col, led.radius + 2, 0.0, 1.0, 0.0, 0.0)
            mask |= np.where(ring.area(height, width), 8, 0)
    lit = []
    for frame in range(frames):
        radiance = [background.copy() for _ in range(3)]
        seen = []
        for led in leds:
            phase = None if phases is None else phases[frame]
            fractions = led.fractions(frame, ratio, ratio_vs, phase)
            area = led.area(height, width)
            for exposure in range(3):
                radiance[exposure] = radiance[exposure] + np.where(area, led.level * fractions[exposure], 0.0)
            seen.append("".join("LSV"[k] if fractions[k] > 0 else "-" for k in range(3)))
        out.triple(f"{stem}_f{frame:02d}", "led", regs, radiance, mask)
        lit.append(" ".join(seen))
    print(f"{stem}: exposures that catch each source, by frame: " + ", ".join(lit))


def write_triple(folder):
    out = Writer(folder)
    rng = np.random.default_rng(20261220)

    # static, noise-free, across both transitions
    for ratio, ratio_vs in ((1, 1), (1, 256), (16, 16), (16, 256), (256, 256)):
        image = ramp(512, 8, 5.0, 6.0e6, 1, True)
        out.triple(f"tramp_h_r{ratio}_vs{ratio_vs}", "static", triple_registers(512, 8, ratio, ratio_vs),
                   (image, image, image))
    image = ramp(64, 96, 20.0, 3.0e6, 0, True)
    out.triple("tramp_v_r16_vs256", "static", triple_registers(64, 96, 16, 256), (image, image, image))
    image = discs(64, 128, rng, (3.0e6, 2.0e5, 7.0e4, 6.2e4))
    out.triple("tdiscs_r16_vs256", "static", triple_registers(128, 64, 16, 256), (image, image, image))
    image = clipped_borders(32, 96, 2.0e5, 4.0e6)
    out.triple("tborder_r16_vs256", "static", triple_registers(96, 32, 16, 256), (image, image, image))
    image = border_discs(40, 128, 2.5e5, 5.0e6)
    out.triple("tborder_discs_r16_vs256", "static", triple_registers(128, 40, 16, 256), (image, image, image))
    image = clipped_borders(24, 64, 9.0e4, 9.0e4)
    out.triple("tborder_r1_vs256", "static", triple_registers(64, 24, 1, 256), (image, image, image))

    # moving edges
    out.triple("tmoving_r16_vs256", "moving", triple_registers(128, 32, 16, 256), moving_three(32, 128, 4))
    out.triple("tmoving_r16_vs16", "moving", triple_registers(128, 24, 16, 16), moving_three(24, 128, 3))

    # PWM sources that each exposure catches or misses from frame to frame
    background = ramp(128, 48, 1500.0, 9000.0, 1, False)
    leds = [Led(12, 20, 6, 3.0e6, 0.8, 0.25, 0.1), Led(30, 60, 5, 4.0e5, 0.5, 0.1, 0.3),
            Led(24, 100, 7, 6.0e6, 0.35, 0.2, 0.05), Led(8, 90, 0, 2.0e6, 0.7, 0.3, 0.2),
            Led(40, 30, 0, 2.5e6, 0.9, 0.15, 0.6), Led(38, 110, 0, 1.5e6, 0.45, 0.3, 0.4)]
    for lfm in (False, True):
        regs = triple_registers(128, 48, 16, 256, lfm=lfm)
        led_sequence(out, f"led_r16_vs256_lfm{int(lfm)}", regs, background, leds, 8)
    regs = registers(128, 48, 16)
    regs[0x004] |= 1 << 6
    led_sequence(out, "led_dual_r16_lfm1", regs, background, leds, 8)

    # 5% duty source: the long averages it below CLIP_LO, the short catches and clips, the very short misses
    background = ramp(64, 24, 1500.0, 4000.0, 1, False)
    regs = triple_registers(64, 24, 8, 64, lfm=True)
    led_sequence(out, "led_duty5_r8", regs, background, [Led(12, 30, 6, 8.0e5, 2.5, 0.05, 0.0)], 4,
                 phases=[0.97, 0.9775, 0.985, 0.9925], low_duty=True)
    out.close()


# split-pixel sensor: pedestals of the low-gain and small-photodiode captures, the low-gain full well
# in low-gain LSB above black, and the noise of each capture in its own LSB
PEDESTAL_S = (48, 52, 56, 44)
PEDESTAL_VS = (80, 84, 76, 88)
FULL_WELL_S = 36000.0
ELECTRONS_PER_LSB_VS = 0.625
READ_NOISE_S = 2.0
READ_NOISE_VS = 4.0
CLIP2 = (29904, 34000, 1, 4)


def split_registers(width, height, ratio, ratio_vs, triple):
    """Split frame with CTRL.MOTION and CTRL.LFM set, which a split frame ignores, and STAGGER 0."""
    regs = triple_registers(width, height, ratio, ratio_vs if triple else 256, lfm=True)
    regs[0x004] = (regs[0x004] & ~(1 << 5)) | int(triple) << 5 | 1 << 7
    regs[0x028] = 0
    regs[0x0C0] = 0
    regs[0x0B4] = CLIP2[0]
    regs[0x0B8] = CLIP2[1]
    regs[0x0BC] = CLIP2[3] << 16 | CLIP2[2]
    regs[0x0F0] = PEDESTAL_S[0] | PEDESTAL_S[1] << 16
    regs[0x0F4] = PEDESTAL_S[2] | PEDESTAL_S[3] << 16
    regs[0x0F8] = PEDESTAL_VS[0] | PEDESTAL_VS[1] << 16
    regs[0x0FC] = PEDESTAL_VS[2] | PEDESTAL_VS[3] << 16
    return regs


def capture(cfg, signal, pedestal, electrons_per_lsb, read_noise, full_well, rng):
    """Codes of one capture from its signal in its own LSB above black."""
    height, width = signal.shape
    channel = msa_double.channels(cfg, height, width)
    signal = np.maximum(signal, 0.0)
    if rng is not None:
        electrons = rng.poisson(signal * electrons_per_lsb)
        signal = electrons / electrons_per_lsb + rng.normal(0.0, read_noise, signal.shape)
    signal = np.minimum(signal, full_well)
    linear16 = np.clip(np.floor(signal + np.array(pedestal)[channel] + 0.5), 0, SENSOR_MAX)
    return compand(cfg, linear16)


def split_captures(cfg, radiance, rng=None):
    """High gain, low gain and small photodiode of one radiance in high-gain LSB.

    The low gain collects the same electrons into an LSB RATIO times larger, so its shot noise in its own
    LSB is that of the high gain divided by the square root of the ratio, and the large photodiode's full
    well clips it below its largest code. The small photodiode sees RATIO_VS times less light."""
    height, width = radiance.shape
    gain = np.array(CHANNEL_GAIN)[msa_double.channels(cfg, height, width)]
    signal = radiance * gain
    ratio, ratio_vs = cfg.ratio / 128.0, cfg.ratio_vs / 128.0
    high = capture(cfg, signal, PEDESTAL, ELECTRONS_PER_LSB, READ_NOISE_LSB, SENSOR_MAX, rng)
    low = capture(cfg, signal / ratio, PEDESTAL_S, ELECTRONS_PER_LSB * ratio, READ_NOISE_S, FULL_WELL_S, rng)
    small = capture(cfg, signal / ratio_vs, PEDESTAL_VS, ELECTRONS_PER_LSB_VS, READ_NOISE_VS, SENSOR_MAX, rng)
    return high, low, small


def pwm_level(leds, height, width, frame):
    """Radiance of PWM sources averaged over the one exposure window that every capture shares."""
    image = np.zeros((height, width))
    for led in leds:
        fraction = lit_fraction(0.0, 1.0, led.period, led.duty, led.phase + frame * FRAME_PERIOD)
        image = image + np.where(led.area(height, width), led.level * fraction, 0.0)
    return image


def write_split(folder):
    out = Writer(folder)
    rng = np.random.default_rng(20261221)

    # static, noise-free, across the high-gain clip and the low-gain full well
    for triple, ratio, ratio_vs in ((False, 16, 256), (False, 8, 256), (True, 16, 256), (True, 16, 64)):
        image = ramp(512, 8, 5.0, 4.0e6, 1, True)
        stem = f"sramp_h_r{ratio}_vs{ratio_vs}" if triple else f"sramp_h_dual_r{ratio}"
        out.split(stem, "static", split_registers(512, 8, ratio, ratio_vs, triple), image)
    image = ramp(64, 96, 20.0, 3.0e6, 0, True)
    out.split("sramp_v_r16_vs256", "static", split_registers(64, 96, 16, 256, True), image)
    image = discs(64, 128, rng, (3.0e6, 2.0e5, 7.0e4, 6.2e4))
    out.split("sdiscs_r16_vs256", "static", split_registers(128, 64, 16, 256, True), image)
    image = border_discs(40, 128, 2.5e5, 5.0e6)
    out.split("sborder_discs_r16_vs256", "static", split_registers(128, 40, 16, 256, True), image)
    image = clipped_borders(32, 96, 2.0e5, 4.0e6)
    out.split("sborder_dual_r16", "static", split_registers(96, 32, 16, 256, False), image)

    # moving edges: the scene moves between frames and never between the captures of a frame
    for frame in range(3):
        image = moving_edges(32, 128, 4 * frame)[1]
        out.split(f"smoving_r16_vs256_f{frame:02d}", "moving", split_registers(128, 32, 16, 256, True), image)

    # PWM sources, lit alike in every capture
    background = ramp(128, 48, 1500.0, 9000.0, 1, False)
    leds = [Led(12, 20, 6, 3.0e6, 0.8, 0.25, 0.1), Led(30, 60, 5, 4.0e5, 0.5, 0.1, 0.3),
            Led(24, 100, 7, 6.0e6, 0.35, 0.2, 0.05), Led(8, 90, 0, 2.0e6, 0.7, 0.3, 0.2)]
    for frame in range(4):
        image = background + pwm_level(leds, 48, 128, frame)
        out.split(f"sled_r16_vs256_f{frame:02d}", "led", split_registers(128, 48, 16, 256, True), image)

    # noise per capture, and the noise-free twin
    image = noisy_scene(32, 128) * 40.0
    for triple in (False, True):
        stem = "snoisy_r16_vs256" if triple else "snoisy_dual_r16"
        regs = split_registers(128, 32, 16, 256, triple)
        out.split(f"{stem}_clean", "static", regs, image)
        for frame in range(2):
            out.split(f"{stem}_f{frame:02d}", "noisy", regs, image, rng=rng)
    out.close()


def write_main(folder):
    check_ref_segments(ref_segments())
    out = Writer(folder)
    rng = np.random.default_rng(20240611)

    # static, noise-free
    out.scene("ramp_h_lin_r16", "static", 16, registers(256, 16, 16),
              ramp(256, 16, 0.0, 90000.0, 1, False))
    out.scene("ramp_h_log_r256", "static", 256, registers(256, 8, 256),
              ramp(256, 8, 5.0, 4.0e6, 1, True))
    out.scene("ramp_v_lin_r1", "static", 1, registers(64, 128, 1),
              ramp(64, 128, 0.0, 70000.0, 0, False))
    out.scene("ramp_v_log_r16", "static", 16, registers(96, 96, 16, phase=3),
              ramp(96, 96, 10.0, 8.0e5, 0, True))
    out.scene("ramp_h_wide_r16", "static", 16, registers(3840, 16, 16),
              ramp(3840, 16, 2.0, 9.0e5, 1, True))
    out.scene("ramp_h_clip_r16", "static", 16, registers(512, 4, 16), ramp(512, 4, 52000.0, 66000.0, 1, False))
    out.scene("ramp_h_clip_r256", "static", 256, registers(512, 4, 256),
              ramp(512, 4, 52000.0, 66000.0, 1, False))
    out.scene("ramp_h_steep_r256", "static", 256, registers(512, 4, 256, clip=(0xEE00, 0xF000, 1, 1)),
              ramp(512, 4, 56000.0, 64000.0, 1, False))
    out.scene("discs_r16", "static", 16, registers(128, 64, 16),
              discs(64, 128, rng, (3.0e5, 1.2e5, 7.0e4, 6.2e4)))
    out.scene("discs_r256", "static", 256, registers(192, 64, 256, phase=2, pattern=1),
              discs(64, 192, rng, (5.0e6, 1.0e6, 2.0e5, 7.0e4)))
    out.scene("border_clip_r256", "static", 256, registers(64, 32, 256), border_region(32, 64, 2.0e6))
    out.scene("border_clip_r1", "static", 1, registers(64, 16, 1), border_region(16, 64, 9.0e4))
    out.scene("border_clip_r16", "static", 16, registers(128, 24, 16, phase=1), border_region(24, 128, 4.0e5))

    # moving edges
    long_image, short_image = moving_edges(32, 128, 4)
    out.scene("moving_edges_r16", "moving", 16, registers(128, 32, 16), long_image, short_image)
    long_image, short_image = moving_edges(24, 256, 7)
    out.scene("moving_edges_r256", "moving", 256, registers(256, 24, 256), long_image, short_image)
    long_image, short_image = moving_edges(16, 64, 3)
    out.scene("moving_edges_r1", "moving", 1, registers(64, 16, 1), long_image, short_image)

    # noisy static sequence for temporal filtering, and its noise-free twin
    image = noisy_scene(32, 128)
    regs = registers(128, 32, 16, tnr=True)
    out.scene("noisy_r16_clean", "static", 16, regs, image)
    for frame in range(16):
        out.scene(f"noisy_r16_f{frame:02d}", "noisy", 16, regs, image, rng=rng)
    out.close()

    write_denoise(Path(folder) / "denoise")
    write_mc_denoise(Path(folder) / "mc_denoise")
    write_triple(Path(folder) / "triple")
    write_split(Path(folder) / "split")


def write_unit(folder):
    """Small scenes for the model's own self-test."""
    check_ref_segments(ref_segments())
    out = Writer(folder)
    rng = np.random.default_rng(7)
    out.scene("unit_ramp_h_r16", "static", 16, registers(64, 8, 16), ramp(64, 8, 0.0, 90000.0, 1, False))
    out.scene("unit_ramp_h_r256", "static", 256, registers(64, 8, 256), ramp(64, 8, 5.0, 4.0e6, 1, True))
    out.scene("unit_ramp_v_r1", "static", 1, registers(16, 32, 1, phase=3), ramp(16, 32, 0.0, 70000.0, 0, False))
    out.scene("unit_ramp_h_steep_r256", "static", 256, registers(128, 4, 256, clip=(0xEE00, 0xF000, 1, 1)),
              ramp(128, 4, 59000.0, 63000.0, 1, False))
    out.scene("unit_discs_r16", "static", 16, registers(48, 24, 16, phase=2, pattern=1),
              discs(24, 48, rng, (3.0e5, 6.2e4)))
    out.scene("unit_border_r256", "static", 256, registers(32, 16, 256), border_region(16, 32, 2.0e6))
    long_image, short_image = moving_edges(16, 64, 4)
    out.scene("unit_moving_r16", "moving", 16, registers(64, 16, 16), long_image, short_image)
    out.close()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", nargs="?", default="build/scenes", help="output folder")
    parser.add_argument("--unit", action="store_true", help="write the small self-test scenes instead")
    args = parser.parse_args()
    if args.unit:
        write_unit(args.folder)
    else:
        write_main(args.folder)
    return 0


if __name__ == "__main__":
    sys.exit(main())
