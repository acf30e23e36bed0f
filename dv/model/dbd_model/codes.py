import os

import numpy as np

Z = 64
MTX_DEPTH = 4096
NCODE = 16

# directory entry {kcols, cols, layers, base}
DIR_BASE_LSB = 0
DIR_LAYERS_LSB = 12
DIR_COLS_LSB = 19
DIR_KCOLS_LSB = 26

# matrix RAM entry
MTX_SHIFT_LSB = 0
MTX_OFFSET_LSB = 6     # the layer's min-sum offset minus 1, read from the layer's last word
MTX_COL_LSB = 8
MTX_EOL_BIT = 15
BETA_MIN = 1
BETA_MAX = 4

DEFAULT_PATH = 'dv/tests/cases/ldpc_codes.txt'


class Code:
    def __init__(self, index, name, cols, kcols, layers, base=0, betas=None):
        self.index = index
        self.name = name
        self.Z = Z
        self.cols = cols
        self.kcols = kcols
        self.layers = [[(int(c), int(s)) for c, s in layer] for layer in layers]
        self.base = base
        self._betas = None
        if betas is not None:
            self.betas = betas
        self.N = cols * Z
        self.K = kcols * Z
        self.M = len(self.layers) * Z
        self._h = None

    @property
    def rate(self):
        return self.kcols / self.cols

    @property
    def edges(self):
        return sum(len(layer) for layer in self.layers)

    @property
    def betas(self):
        """Min-sum offset of every layer, 1 to 4 LLR steps; 1 for a code that sets none."""
        if self._betas is None:
            return [BETA_MIN] * len(self.layers)
        if len(self._betas) != len(self.layers):
            raise ValueError('%s: %d offsets for %d layers' % (self.name, len(self._betas), len(self.layers)))
        return self._betas

    @betas.setter
    def betas(self, values):
        values = [int(v) for v in values]
        if any(not BETA_MIN <= v <= BETA_MAX for v in values):
            raise ValueError('%s: offset outside %d to %d' % (self.name, BETA_MIN, BETA_MAX))
        self._betas = values

    def beta_text(self):
        betas = self.betas
        return str(betas[0]) if len(set(betas)) == 1 else ','.join(str(b) for b in betas)

    def matrix_words(self):
        """Every word of a layer carries the layer's offset field; the decoder reads it from the last word."""
        words = []
        for layer, beta in zip(self.layers, self.betas):
            for position, (column, shift) in enumerate(layer):
                eol = 1 if position == len(layer) - 1 else 0
                words.append((eol << MTX_EOL_BIT) | (column << MTX_COL_LSB) | ((beta - 1) << MTX_OFFSET_LSB)
                             | (shift << MTX_SHIFT_LSB))
        return words

    def directory_entry(self, base=None):
        base = self.base if base is None else base
        return ((self.kcols << DIR_KCOLS_LSB) | (self.cols << DIR_COLS_LSB)
                | (len(self.layers) << DIR_LAYERS_LSB) | (base << DIR_BASE_LSB))

    def parity_check_matrix(self):
        if self._h is None:
            h = np.zeros((self.M, self.N), dtype=np.uint8)
            lanes = np.arange(Z)
            for row, layer in enumerate(self.layers):
                for column, shift in layer:
                    h[row * Z + lanes, column * Z + (lanes + shift) % Z] ^= 1
            self._h = h
        return self._h

    def __repr__(self):
        return 'Code(%d, %s, N=%d, K=%d, layers=%d, edges=%d)' % (
            self.index, self.name, self.N, self.K, len(self.layers), self.edges)


def layer_bit_index(code, layer):
    lanes = np.arange(Z)
    return np.array([column * Z + (lanes + shift) % Z for column, shift in layer], dtype=np.int64)


def syndrome(code, bits):
    bits = np.asarray(bits, dtype=np.uint8)
    single = bits.ndim == 1
    bits = np.atleast_2d(bits)
    parts = []
    for layer in code.layers:
        index = layer_bit_index(code, layer)
        parts.append(np.bitwise_xor.reduce(bits[:, index], axis=1))
    result = np.concatenate(parts, axis=1)
    return result[0] if single else result


def from_words(index, words, directory_entry, name=None):
    base = (directory_entry >> DIR_BASE_LSB) & 0xFFF
    layer_count = (directory_entry >> DIR_LAYERS_LSB) & 0x7F
    cols = (directory_entry >> DIR_COLS_LSB) & 0x7F
    kcols = (directory_entry >> DIR_KCOLS_LSB) & 0x7F
    layers = []
    betas = []
    address = base
    for _ in range(layer_count):
        layer = []
        while True:
            word = words[address]
            address += 1
            layer.append(((word >> MTX_COL_LSB) & 0x7F, (word >> MTX_SHIFT_LSB) & 0x3F))
            if (word >> MTX_EOL_BIT) & 1:
                break
        layers.append(layer)
        betas.append(((word >> MTX_OFFSET_LSB) & 3) + 1)
    return Code(index, name or 'code%d' % index, cols, kcols, layers, base, betas)


def matrix_image(code_dict):
    image = [0] * MTX_DEPTH
    for code in code_dict.values():
        for offset, word in enumerate(code.matrix_words()):
            image[code.base + offset] = word
    return image


def directory(code_dict):
    entries = [None] * NCODE
    for code in code_dict.values():
        entries[code.index] = code.directory_entry()
    return entries


def _repo_path(path):
    if os.path.isabs(path) or os.path.exists(path):
        return path
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), '..', '..', '..'))
    return os.path.join(root, path)


def load(path=DEFAULT_PATH):
    """Codes of the code file, keyed by directory index. The matrix lines must agree with the layers."""
    code_dict = {}
    image = {}
    current = None
    ended = False
    with open(_repo_path(path)) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith('#'):
                continue
            if ended:
                raise ValueError('text after end in %s' % path)
            kind = fields[0]
            if kind == 'code':
                values = dict(zip(fields[3::2], fields[4::2]))
                current = Code(int(fields[1]), fields[2], int(values['cols']), int(values['kcols']), [],
                               int(values['base']))
                current.declared_layers = int(values['layers'])
                current.declared_edges = int(values['edges'])
                current.declared_dir = int(values['dir'], 16)
                current.clocks_per_iteration = int(values['clocks'])
                current.overhead = int(values['overhead']) if 'overhead' in values else None
                current.declared_betas = [int(v) for v in values.get('beta', '1').split(',')]
                code_dict[current.index] = current
            elif kind == 'layer':
                if int(fields[1]) != len(current.layers):
                    raise ValueError('layer %s out of order' % fields[1])
                current.layers.append([tuple(int(v) for v in edge.split(':')) for edge in fields[2:]])
            elif kind == 'matrix':
                for offset, word in enumerate(fields[2:]):
                    image[int(fields[1]) + offset] = int(word, 16)
            elif kind == 'end':
                ended = True
            else:
                raise ValueError('unknown line %r' % line)
    if not ended:
        raise ValueError('%s has no end line' % path)

    for code in code_dict.values():
        code.M = len(code.layers) * Z
        if len(code.layers) != code.declared_layers or code.edges != code.declared_edges:
            raise ValueError('%s: shape does not match its code line' % code.name)
        betas = code.declared_betas
        if len(betas) == 1:
            betas = betas * len(code.layers)
        if len(betas) != len(code.layers):
            raise ValueError('%s: %d offsets for %d layers' % (code.name, len(betas), len(code.layers)))
        code.betas = betas
        if code.directory_entry() != code.declared_dir:
            raise ValueError('%s: directory entry 0x%x, file says 0x%x'
                             % (code.name, code.directory_entry(), code.declared_dir))
        for offset, word in enumerate(code.matrix_words()):
            if image.get(code.base + offset) != word:
                raise ValueError('%s: matrix word %d differs from its layers' % (code.name, offset))
    return code_dict


def by_name(code_dict, name):
    for code in code_dict.values():
        if code.name == name:
            return code
    raise KeyError(name)


def write(code_dict, path, header='# written by dv/model/dbd_model/codes.py'):
    from . import ldpc
    lines = [header]
    image = {}
    for index in sorted(code_dict):
        code = code_dict[index]
        per_iteration = ldpc.clocks_per_iteration(code)
        overhead = ldpc.cap_cost(code, 2) - 2 * per_iteration
        lines.append('code %d %s cols %d kcols %d layers %d base %d edges %d dir 0x%09x clocks %d overhead %d beta %s'
                     % (index, code.name, code.cols, code.kcols, len(code.layers), code.base, code.edges,
                        code.directory_entry(), per_iteration, overhead, code.beta_text()))
        for number, layer in enumerate(code.layers):
            lines.append('layer %d %s' % (number, ' '.join('%d:%d' % edge for edge in layer)))
        for offset, word in enumerate(code.matrix_words()):
            image[code.base + offset] = word
    addresses = sorted(image)
    start = 0
    while start < len(addresses):
        run = [addresses[start]]
        while (start + len(run) < len(addresses) and len(run) < 16
               and addresses[start + len(run)] == run[-1] + 1):
            run.append(addresses[start + len(run)])
        lines.append('matrix %d %s' % (run[0], ' '.join('%04x' % image[a] for a in run)))
        start += len(run)
    lines.append('end')
    with open(path, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
