import math
import time

import numpy as np

from dbd_model import bp, codes, crc, dmp, encoder, gen, ldpc

MC_QPSK = dmp.MOD_QPSK | (1 << 16)
TARGET_BLER = 0.01
DECODERS = ('fixed', 'float')

POOL = 256                # codewords per code, picked at random for every frame
BLOCK = 100               # frames drawn from one named generator
STEP_DB = 0.05            # grid of every measured Es/N0
COARSE_ERRORS = 20
COARSE_FRAMES = 1000
COARSE_POINTS = 40
FINE_ERRORS = 100
FINE_ERRORS_BELOW = 50    # enough for a point already below the target
FINE_FRAMES = 40000
WALK_POINTS = 8
BATCH_FRAMES = {1536: 1000, 6144: 400}
ESNO_RANGE = (-4.0, 10.0)

SETTINGS = dict(modulation='QPSK', target_bler=TARGET_BLER, pool=POOL, block=BLOCK, step_db=STEP_DB,
                coarse_errors=COARSE_ERRORS, coarse_frames=COARSE_FRAMES, fine_errors=FINE_ERRORS,
                fine_errors_below=FINE_ERRORS_BELOW, fine_frames=FINE_FRAMES)


class SearchError(Exception):
    pass


# CODEWORDS AND CHANNEL

class Link:
    def __init__(self, code, seed):
        self.code = code
        self.seed = seed
        rng = gen.rng_for('%s %s codewords' % (seed, code.name))
        info = rng.integers(0, 2, (POOL, code.K)).astype(np.uint8)
        for row in info:
            row[-16:] = crc.crc_bits(crc.crc16(row[:-16]))
        words = np.array([encoder.encode(code, row) for row in info])
        if codes.syndrome(code, words).any():
            raise SearchError('%s: an encoded codeword fails its checks' % code.name)
        self.info = info
        self.points = np.array([dmp.symbol_points(MC_QPSK, word) for word in words])

    def frames(self, esno_db, first_block, blocks, decoder):
        """Decoder input and sent information bits of consecutive blocks at one Es/N0."""
        picks = []
        received = []
        esno = 10 ** (esno_db / 10)
        sigma = math.sqrt(0.5 / esno)
        for block in range(first_block, first_block + blocks):
            rng = gen.rng_for('%s %s %+.2f dB block %d' % (self.seed, self.code.name, esno_db, block))
            pick = rng.integers(0, POOL, BLOCK)
            noise = rng.standard_normal((2, BLOCK, self.points.shape[1]))
            picks.append(pick)
            received.append(self.points[pick] + sigma * (noise[0] + 1j * noise[1]))
        pick = np.concatenate(picks)
        y = np.concatenate(received)

        if decoder == 'float':
            # QPSK bit b0 rides on Q and b1 on I, each a BPSK of amplitude 1/sqrt(2)
            gain = 2 * math.sqrt(2) * esno
            return np.concatenate([gain * y.imag, gain * y.real], axis=1), self.info[pick]

        i = np.clip(np.floor(y.real * dmp.UNIT + 0.5), -32768, 32767).astype(np.int64)
        q = np.clip(np.floor(y.imag * dmp.UNIT + 0.5), -32768, 32767).astype(np.int64)
        llr = dmp.demap(i.ravel(), q.ravel(), MC_QPSK, dmp.ideal_scale(esno_db))
        llr = llr.reshape(y.shape + (2,)).transpose(0, 2, 1).reshape(y.shape[0], -1)
        if not np.array_equal(llr[0], dmp.burst_llr(i[0], q[0], MC_QPSK, dmp.ideal_scale(esno_db))):
            raise SearchError('batch demapping differs from the demapper model')
        return llr, self.info[pick]


# DECODERS

def block_errors(code, decoder, received, sent, cap):
    if decoder == 'fixed':
        _, _, _, info = ldpc.decode_batch(code, received, cap)
    else:
        hard, _, _ = bp.decode(code, received, cap)
        info = hard[:, :code.K]
    return int(np.count_nonzero((info != sent).any(axis=1)))


# CROSSING SEARCH

class Search:
    def __init__(self, code, decoder, seed, cap, report=print):
        self.code = code
        self.decoder = decoder
        self.cap = cap
        self.report = report
        self.link = Link(code, seed)
        self.counts = {}          # grid index: [frames, errors]

    def esno(self, grid):
        return round(grid * STEP_DB, 2)

    def bler(self, grid):
        frames, errors = self.counts[grid]
        return errors / frames

    def run(self, grid, missing, frames_limit):
        """Add frames at one grid point until missing(frames, errors) is 0 or the frame limit is reached."""
        esno_db = self.esno(grid)
        if not ESNO_RANGE[0] <= esno_db <= ESNO_RANGE[1]:
            raise SearchError('%s %s: the search left %.1f to %.1f dB'
                              % (self.code.name, self.decoder, ESNO_RANGE[0], ESNO_RANGE[1]))
        counts = self.counts.setdefault(grid, [0, 0])
        added = False
        while counts[0] < frames_limit and missing(*counts) > 0:
            estimate = (counts[1] + 1) / (counts[0] + 1) if counts[0] else 0.5
            frames = min(missing(*counts) / estimate, BATCH_FRAMES[self.code.N], frames_limit - counts[0])
            blocks = max(1, int(math.ceil(frames / BLOCK)))
            received, sent = self.link.frames(esno_db, counts[0] // BLOCK, blocks, self.decoder)
            counts[0] += blocks * BLOCK
            counts[1] += block_errors(self.code, self.decoder, received, sent, self.cap)
            added = True
        if added:
            self.report('%-11s %-5s Es/N0 %+6.2f dB  frames %6d  errors %5d  BLER %.4f'
                        % (self.code.name, self.decoder, esno_db, counts[0], counts[1], counts[1] / counts[0]))

    def coarse(self, grid):
        self.run(grid, lambda frames, errors: COARSE_ERRORS - errors, COARSE_FRAMES)

    def fine(self, grid):
        def missing(frames, errors):
            below = frames > 0 and errors < TARGET_BLER * frames
            return (FINE_ERRORS_BELOW if below else FINE_ERRORS) - errors
        self.run(grid, missing, FINE_FRAMES)

    def rough_crossing(self):
        start = 0.5 + 10 * math.log10(2 * self.code.rate)
        grid = int(round(start / STEP_DB))
        above = below = None
        for _ in range(COARSE_POINTS):
            self.coarse(grid)
            bler = self.bler(grid)
            if bler >= TARGET_BLER:
                above = grid
                if below is not None:
                    break
                grid += 10 if bler > 0.5 else 4 if bler > 0.05 else 2
            else:
                below = grid
                if above is not None:
                    break
                grid -= 10
        else:
            raise SearchError('%s %s: no coarse bracket in %d points' % (self.code.name, self.decoder, COARSE_POINTS))
        return self.interpolate(above, below, rough=True)[0]

    def interpolate(self, above, below, rough=False):
        rates = []
        for grid in (above, below):
            frames, errors = self.counts[grid]
            if errors == 0 and not rough:
                raise SearchError('%s %s: no block error at %.2f dB' % (self.code.name, self.decoder, self.esno(grid)))
            rates.append(max(errors, 0.5) / frames)
        high, low = (math.log10(rate) for rate in rates)
        fraction = (high - math.log10(TARGET_BLER)) / (high - low)
        return self.esno(above) + fraction * (self.esno(below) - self.esno(above)), fraction, high - low

    def crossing(self):
        started = time.time()
        rough = self.rough_crossing()

        # fine bracket on neighbouring grid points
        above = int(math.floor(rough / STEP_DB + 1e-9))
        self.fine(above)
        walked = 0
        while self.bler(above) < TARGET_BLER:
            above -= 1
            self.fine(above)
            walked += 1
            if walked > WALK_POINTS:
                raise SearchError('%s %s: no fine bracket below %.2f dB' % (self.code.name, self.decoder, rough))
        below = above + 1
        self.fine(below)
        while self.bler(below) >= TARGET_BLER:
            above, below = below, below + 1
            self.fine(below)
            walked += 1
            if walked > WALK_POINTS:
                raise SearchError('%s %s: no fine bracket above %.2f dB' % (self.code.name, self.decoder, rough))

        esno_db, fraction, decades = self.interpolate(above, below)
        spread = [0.4343 / math.sqrt(self.counts[grid][1]) for grid in (above, below)]
        sigma = STEP_DB / decades * math.hypot((1 - fraction) * spread[0], fraction * spread[1])
        return dict(code=self.code.name, decoder=self.decoder, esno_db=esno_db, sigma_db=sigma,
                    bracket=[[self.esno(grid)] + self.counts[grid] for grid in (above, below)],
                    points=[[self.esno(grid)] + self.counts[grid] for grid in sorted(self.counts)],
                    frames=sum(counts[0] for counts in self.counts.values()),
                    seconds=time.time() - started)
