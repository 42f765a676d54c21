"""CFAR detection model written from the datapath specification."""

import math

N_DOPPLER = 128
LIST_MAX = 4096
SNR_MAX = 511


def decode(entry):
    exponent = entry >> 11
    mantissa = entry & 0x7FF
    if exponent == 0:
        return mantissa
    return (2048 + mantissa) << (exponent - 1)


def encode(power):
    if power < 2048:
        return power
    lead = power.bit_length() - 1
    exponent = lead - 10
    if exponent > 31:
        raise ValueError("power beyond the map format")
    return (exponent << 11) | ((power >> (lead - 11)) & 0x7FF)


def log_table(index):
    return int(math.floor(16.0 * math.log2(1.0 + index / 32.0) + 0.5))


LOG_TABLE = [log_table(i) for i in range(32)]


def log2_entry(entry):
    value = decode(entry)
    if value == 0:
        return 0
    lead = value.bit_length() - 1
    fraction = ((value << 5) >> lead) & 31
    return 16 * lead + LOG_TABLE[fraction]


def reciprocal(count):
    # round(65536 / n) with exact integers
    return (2 * 65536 + count) // (2 * count)


class Settings:
    def __init__(self, ctrl, scale):
        def clamp(value):
            return min(max(value, 1), 8)

        self.os_mode = ctrl & 1
        self.guard_range = (ctrl >> 4) & 3
        self.guard_doppler = (ctrl >> 8) & 3
        self.train_range = clamp((ctrl >> 12) & 15)
        self.train_doppler = clamp((ctrl >> 16) & 15)
        self.rank = (ctrl >> 24) & 31
        self.scale = scale


def training_cells(grid, n_range, row, col, settings):
    cells = []
    for j in range(settings.guard_doppler + 1,
                   settings.guard_doppler + settings.train_doppler + 1):
        cells.append(grid[row][(col + j) % N_DOPPLER])
        cells.append(grid[row][(col - j) % N_DOPPLER])
    for j in range(settings.guard_range + 1,
                   settings.guard_range + settings.train_range + 1):
        if row + j < n_range:
            cells.append(grid[row + j][col])
        if row - j >= 0:
            cells.append(grid[row - j][col])
    return cells


def is_peak(grid, n_range, row, col):
    cell = grid[row][col]
    here = row * N_DOPPLER + col
    for di in (-1, 0, 1):
        for dj in (-1, 0, 1):
            if di == 0 and dj == 0:
                continue
            other_row = row + di
            if other_row < 0 or other_row >= n_range:
                continue
            other_col = (col + dj) % N_DOPPLER
            other = grid[other_row][other_col]
            if other_row * N_DOPPLER + other_col < here:
                if not cell > other:
                    return False
            elif not cell >= other:
                return False
    return True


def evaluate(grid, n_range, row, col, settings):
    """Return (passes threshold, noise entry) for one cell."""
    cell = grid[row][col]
    cells = training_cells(grid, n_range, row, col, settings)
    count = len(cells)
    if settings.os_mode:
        rank = min(max(settings.rank, 1), count)
        noise = sorted(cells)[rank - 1]
        passed = decode(cell) * 256 > decode(noise) * settings.scale
    else:
        total = sum(decode(c) for c in cells)
        passed = decode(cell) * count * 256 > total * settings.scale
        noise = encode((total * reciprocal(count)) >> 16)
    return passed, noise


def detect(grid, n_range, ctrl, scale):
    """Detections in scan order as (range, doppler, snr, noise)."""
    settings = Settings(ctrl, scale)
    found = []
    for row in range(n_range):
        for col in range(N_DOPPLER):
            if not is_peak(grid, n_range, row, col):
                continue
            passed, noise = evaluate(grid, n_range, row, col, settings)
            if not passed:
                continue
            snr = log2_entry(grid[row][col]) - log2_entry(noise)
            snr = min(max(snr, 0), SNR_MAX)
            found.append((row, col, snr, noise))
    return found


def detection_list(grid, n_range, ctrl, scale, aborted=False):
    """Return (list, total, drops) of one frame."""
    if aborted:
        return [], 0, 0
    found = detect(grid, n_range, ctrl, scale)
    total = len(found)
    if total <= LIST_MAX:
        return found, total, 0
    keys = sorted(((det[2] << 15) | (32767 - index), index)
                  for index, det in enumerate(found))
    kept = sorted(index for _, index in keys[-LIST_MAX:])
    return [found[i] for i in kept], total, total - LIST_MAX


def tone_dropped(grid, n_range, ctrl, scale, aborted, tone, cell):
    """End marker flag: a frame with the tone on whose first pass found the tone
    cell and whose overflow selection left it out of the list."""
    if not tone or aborted:
        return False
    found = detect(grid, n_range, ctrl, scale)
    listed, _, drops = detection_list(grid, n_range, ctrl, scale)
    first = any((d[0], d[1]) == cell for d in found)
    kept = any((d[0], d[1]) == cell for d in listed)
    return drops > 0 and first and not kept


def own_entries(grid, found):
    """Map entry of each listed detection, sent with its disambiguation request."""
    return [grid[row][col] for row, col, _, _ in found]


def scan_cells(grid, n_range):
    """Cells of the dilation pass in scan order as (range, doppler, value, last)."""
    cells = []
    for row in range(n_range):
        for col in range(N_DOPPLER):
            cells.append((row, col, grid[row][col], False))
    row, col, value, _ = cells[-1]
    cells[-1] = (row, col, value, True)
    return cells


def velocity_passes(vel, aborted):
    """A frame runs both velocity passes when the feature is on and it is not aborted."""
    return bool(vel) and not aborted


def end_no_map(vel, aborted, no_map):
    """vel_no_map of the end marker, from the unit's no_map seen in the stage."""
    return bool(vel) and (bool(aborted) or bool(no_map))
