#!/usr/bin/env python3
"""Write RSA test vectors for the top-level testbench into dv/tests/cases."""

import argparse
import hashlib
import os
import random

from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives.asymmetric import padding, rsa

SIZES = [1024, 1536, 2048, 2560, 3072, 3584, 4096]
BUILDS = {"large": (32, 4096), "small": (8, 2048)}
E = 65537


def is_probable_prime(n, rng):
    if n < 2:
        return False
    for p in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if n % p == 0:
            return n == p
    d, r = n - 1, 0
    while d % 2 == 0:
        d //= 2
        r += 1
    for _ in range(40):
        a = rng.randrange(2, n - 1)
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(r - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def is_prime32(n):
    d, r = n - 1, 0
    while d % 2 == 0:
        d //= 2
        r += 1
    for a in (2, 7, 61):
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(r - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def channel_moduli():
    primes, composites = [], []
    for c in range(1, 4096, 2):
        m = 2**32 - c
        if is_prime32(m):
            primes.append(m)
        elif all(m % f for f in range(3, 4097, 2)):
            composites.append(m)
    return primes + composites


def montgomery_m(bits, lanes, moduli):
    a = -(-bits // (32 * lanes))
    k = lanes * a + 1
    m = 1
    for i in range(k):
        m *= moduli[2 * i]
    return m


# The package draws keys from the operating system only, so the primes come
# from a seeded generator and the key objects are built from their numbers.
def seeded_key(bits, seed):
    rng = random.Random(seed)
    half = bits // 2
    while True:
        primes = []
        while len(primes) < 2:
            cand = rng.getrandbits(half) | (3 << (half - 2)) | 1
            if (cand - 1) % E and is_probable_prime(cand, rng):
                primes.append(cand)
        p, q = max(primes), min(primes)
        n = p * q
        if p != q and n.bit_length() == bits:
            break
    d = pow(E, -1, (p - 1) * (q - 1))
    numbers = rsa.RSAPrivateNumbers(
        p=p,
        q=q,
        d=d,
        dmp1=rsa.rsa_crt_dmp1(d, p),
        dmq1=rsa.rsa_crt_dmq1(d, q),
        iqmp=rsa.rsa_crt_iqmp(p, q),
        public_numbers=rsa.RSAPublicNumbers(E, n),
    )
    return numbers.private_key()


def encode_em(message, bits):
    digest_info = bytes.fromhex("3031300d060960864801650304020105000420")
    t = digest_info + hashlib.sha256(message).digest()
    length = bits // 8
    return int.from_bytes(
        b"\x00\x01" + b"\xff" * (length - len(t) - 3) + b"\x00" + t, "big")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--sizes", type=int, nargs="*", default=SIZES)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    moduli = channel_moduli()

    for bits in args.sizes:
        seed = 0x534A0000 + bits
        key = seeded_key(bits, seed)
        priv = key.private_numbers()
        pub = priv.public_numbers
        fields = [
            ("bits", bits),
            ("n", pub.n),
            ("e", pub.e),
            ("d", priv.d),
            ("p", priv.p),
            ("q", priv.q),
            ("dp", priv.dmp1),
            ("dq", priv.dmq1),
            ("qinv", priv.iqmp),
        ]
        for build, (lanes, max_bits) in BUILDS.items():
            if bits <= max_bits:
                m = montgomery_m(bits, lanes, moduli)
                fields.append(("r2_" + build, m * m % pub.n))

        msg_rng = random.Random(seed + 1)
        for index in range(2):
            message = bytes(msg_rng.getrandbits(8) for _ in range(32 + index))
            sig = int.from_bytes(
                key.sign(message, padding.PKCS1v15(), hashes.SHA256()), "big")
            em = encode_em(message, bits)
            assert pow(sig, pub.e, pub.n) == em
            assert pow(em, priv.d, pub.n) == sig
            fields.append(("msg%d" % index, int.from_bytes(message, "big")))
            fields.append(("em%d" % index, em))
            fields.append(("sig%d" % index, sig))

        path = os.path.join(args.out, "rsa_%d.txt" % bits)
        with open(path, "w") as out:
            for name, value in fields:
                out.write("%s %x\n" % (name, value))


if __name__ == "__main__":
    main()
