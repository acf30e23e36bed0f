import numpy as np

from . import codes as codes_module

LLR_CLIP = 60.0


def _phi(x):
    out = np.clip(x, 1e-12, LLR_CLIP)
    out *= 0.5
    np.tanh(out, out=out)
    np.log(out, out=out)
    np.negative(out, out=out)
    return out


def _check_update(q):
    # q: (degree, Z, batch); returns extrinsic messages of the same shape
    magnitude = _phi(np.abs(q))
    total = magnitude.sum(axis=0, keepdims=True)
    negative = (q < 0)
    parity = np.logical_xor.reduce(negative, axis=0, keepdims=True)
    message = _phi(total - magnitude)
    np.negative(message, out=message, where=np.logical_xor(parity, negative))
    return message


def _checks_hold(indices, hard):
    # hard: (N, batch)
    holds = np.ones(hard.shape[1], dtype=bool)
    for index in indices:
        holds &= ~np.bitwise_xor.reduce(hard[index], axis=0).any(axis=0)
    return holds


def decode(code, llr, max_iterations=50, schedule='layered'):
    """Float sum-product. llr > 0 favours bit 0. Returns (hard bits, iterations, converged)."""
    llr = np.atleast_2d(np.asarray(llr, dtype=np.float64))
    batch = llr.shape[0]
    indices = [codes_module.layer_bit_index(code, layer) for layer in code.layers]
    posterior = llr.copy()
    iterations = np.zeros(batch, dtype=np.int64)

    # Bits run along the first axis and frames along the last, so a layer's gather reads whole rows
    # of frames. Frames that stop are dropped from the working arrays.
    rows = np.arange(batch)
    post = np.ascontiguousarray(llr.T)
    channel = post.copy()
    checks = [np.zeros(index.shape + (batch,)) for index in indices]

    for iteration in range(1, max_iterations + 1):
        if rows.size == 0:
            break
        if schedule == 'layered':
            for layer, index in enumerate(indices):
                q = post[index] - checks[layer]
                checks[layer] = _check_update(q)
                post[index] = q + checks[layer]
        else:
            new_checks = []
            for layer, index in enumerate(indices):
                q = post[index] - checks[layer]
                new_checks.append(_check_update(q))
            post = channel.copy()
            for layer, index in enumerate(indices):
                checks[layer] = new_checks[layer]
                np.add.at(post, index, new_checks[layer])
        iterations[rows] = iteration
        done = _checks_hold(indices, (post < 0).astype(np.uint8))
        if done.any():
            posterior[rows[done]] = post[:, done].T
            keep = ~done
            rows = rows[keep]
            post = np.ascontiguousarray(post[:, keep])
            channel = np.ascontiguousarray(channel[:, keep])
            checks = [np.ascontiguousarray(message[..., keep]) for message in checks]
    posterior[rows] = post.T

    hard = (posterior < 0).astype(np.uint8)
    converged = _checks_hold(indices, np.ascontiguousarray(hard.T))
    return hard, iterations, converged
