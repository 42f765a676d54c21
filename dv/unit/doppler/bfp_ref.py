"""BFP blocks through the reference model's encoder and decoder"""

import ctypes
import os

import numpy as np

BLOCK_WORDS = 8
N_RX = 16
EXP_MAX = 9


class Codec:
    """mrs_bfp_encode and mrs_bfp_decode of libmrs_model.so."""

    def __init__(self, path):
        if not os.path.exists(path):
            raise FileNotFoundError(f"reference model {path} is missing (make {path})")
        self.lib = ctypes.CDLL(os.path.abspath(path))
        i16 = np.ctypeslib.ndpointer(np.int16, flags="C_CONTIGUOUS")
        u32 = np.ctypeslib.ndpointer(np.uint32, flags="C_CONTIGUOUS")
        self.lib.mrs_bfp_encode.argtypes = [i16, i16, u32]
        self.lib.mrs_bfp_encode.restype = None
        self.lib.mrs_bfp_decode.argtypes = [u32, i16, i16]
        self.lib.mrs_bfp_decode.restype = ctypes.c_int

    def encode(self, samples):
        """samples: (..., 16, 2) integer I and Q. Returns (..., 8) block words."""
        samples = np.asarray(samples)
        flat = samples.reshape(-1, N_RX, 2)
        words = np.zeros((flat.shape[0], BLOCK_WORDS), dtype=np.uint32)
        for index, block in enumerate(flat):
            i = np.ascontiguousarray(block[:, 0], dtype=np.int16)
            q = np.ascontiguousarray(block[:, 1], dtype=np.int16)
            out = np.zeros(BLOCK_WORDS, dtype=np.uint32)
            self.lib.mrs_bfp_encode(i, q, out)
            words[index] = out
        return words.reshape(samples.shape[:-2] + (BLOCK_WORDS,))

    def decode(self, words):
        """words: (..., 8). Returns (..., 16, 2) samples and (...) format-error flags."""
        words = np.asarray(words, dtype=np.uint32)
        flat = words.reshape(-1, BLOCK_WORDS)
        samples = np.zeros((flat.shape[0], N_RX, 2), dtype=np.int64)
        errors = np.zeros(flat.shape[0], dtype=bool)
        for index, block in enumerate(flat):
            i = np.zeros(N_RX, dtype=np.int16)
            q = np.zeros(N_RX, dtype=np.int16)
            errors[index] = self.lib.mrs_bfp_decode(np.ascontiguousarray(block), i, q) != 0
            samples[index, :, 0] = i
            samples[index, :, 1] = q
        return samples.reshape(words.shape[:-1] + (N_RX, 2)), errors.reshape(words.shape[:-1])


def random_blocks(rng, shape):
    """Blocks with random scales up to the largest, mantissas and reserved bits,
    packed after the block table of the interface specification."""
    words = np.zeros(shape + (BLOCK_WORDS,), dtype=np.uint32)
    exponent = rng.integers(0, EXP_MAX + 1, shape)
    fraction = rng.integers(0, 8, shape)
    reserved = rng.integers(0, 1 << 25, shape)
    words[..., 0] = (exponent | (fraction << 4) | (reserved << 7)).astype(np.uint32)
    mantissas = rng.integers(0, 1 << 14, shape + (N_RX,))
    bits = np.zeros(shape, dtype=object)
    for x in range(N_RX):
        bits = bits + (mantissas[..., x].astype(object) << (32 + 14 * x))
    for k in range(1, BLOCK_WORDS):
        words[..., k] = ((bits >> (32 * k)) & 0xFFFFFFFF).astype(np.uint32)
    return words


def set_exponent(words, exponent):
    """Block words with the exponent field replaced."""
    words = np.array(words, dtype=np.uint32)
    words[0] = (words[0] & np.uint32(0xFFFFFFF0)) | np.uint32(exponent)
    return words


def to_hex(words):
    """One 256-bit beat as 64 hex digits, word 7 first."""
    return "".join(f"{int(word):08x}" for word in words[::-1])


def from_hex(text):
    value = int(text, 16)
    return np.array([(value >> (32 * k)) & 0xFFFFFFFF for k in range(BLOCK_WORDS)], dtype=np.uint32)
