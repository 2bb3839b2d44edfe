"""Reference model of the Sulmona-FHE multiply-and-relinearize and rotation engines."""

from .arith import barrett_mu, barrett_mul, find_primes, find_psi, ntt_forward, ntt_inverse
from .layout import butterflies, conv_block
from .rns import conv, pconv, scale_a, scale_b

__all__ = [
    "barrett_mu", "barrett_mul", "butterflies", "conv", "conv_block", "find_primes", "find_psi",
    "ntt_forward", "ntt_inverse", "pconv", "scale_a", "scale_b",
]
