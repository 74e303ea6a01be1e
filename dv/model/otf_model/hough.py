# Hough array fill

from . import formats as fmt

EDGE_W = 21


def marked_rows(phit, step, column):
    """Rows of one column marked by a hit, from the 21-bit edge arithmetic of the cells."""
    left = phit
    for _ in range(column):
        left = fmt.to_signed(left + step, EDGE_W)
    right = fmt.to_signed(left + step, EDGE_W)
    low = min(left, right) >> 12
    high = max(left, right) >> 12
    rows = []
    for row in (low, high):
        if 0 <= row < fmt.NUM_ROWS and row not in rows:
            rows.append(row)
    return rows


def hit_marks(phit, step, col_lo, col_hi, win_valid, num_cols=fmt.NUM_COLS):
    """(column, row) pairs marked by one hit, column by column."""
    marks = []
    if not win_valid:
        return marks
    left = phit
    for column in range(num_cols):
        right = fmt.to_signed(left + step, EDGE_W)
        if col_lo <= column <= col_hi:
            low = min(left, right) >> 12
            high = max(left, right) >> 12
            if 0 <= low < fmt.NUM_ROWS:
                marks.append((column, low))
            if high != low and 0 <= high < fmt.NUM_ROWS:
                marks.append((column, high))
        left = right
    return marks


class BinArray:
    """One event buffer: bins[row][column][layer] holds up to four hit indices."""

    def __init__(self, num_cols=fmt.NUM_COLS):
        self.num_cols = num_cols
        self.bins = [[[[] for _ in range(fmt.NUM_LAYERS)] for _ in range(num_cols)]
                     for _ in range(fmt.NUM_ROWS)]
        self.bin_full = False
        self.overflow_marks = 0

    def mark(self, layer, idx, marks):
        for column, row in marks:
            stored = self.bins[row][column][layer]
            if len(stored) < fmt.BIN_HITS:
                stored.append(idx)
            else:
                self.bin_full = True
                self.overflow_marks += 1

    def word(self, row, column, layer):
        return fmt.bin_word(self.bins[row][column][layer])


def fill(lanes, converted, num_cols=fmt.NUM_COLS):
    """Fill a buffer from the event's lanes; converted maps (layer, position) to geom results."""
    array = BinArray(num_cols)
    for layer, lane in enumerate(lanes):
        for position, hit in enumerate(lane):
            result = converted[layer][position]
            marks = hit_marks(result.phit, result.step, result.col_lo, result.col_hi,
                              result.win_valid, num_cols)
            array.mark(layer, hit.idx, marks)
    return array
