Datapath arithmetic
===================

This document gives the arithmetic of every unit exactly enough to reproduce
each value bit for bit. Shifts of signed values are arithmetic. "Round" means add
half of the weight of the lowest kept bit and then shift right, so ties go
towards plus infinity, unless a section says otherwise. "Saturate to n bits"
means clamp to the range of an n-bit two's complement value.

.. include:: datapath/ingest.rst
.. include:: datapath/range_fft.rst
.. include:: datapath/doppler.rst
.. include:: datapath/cfar.rst
.. include:: datapath/snap.rst
.. include:: datapath/ddm.rst
.. include:: datapath/bf.rst
.. include:: datapath/dml.rst
.. include:: datapath/dmle.rst
.. include:: datapath/vel.rst
.. include:: datapath/tone.rst
.. include:: datapath/bfp.rst
.. include:: datapath/mem.rst
.. include:: datapath/pcw.rst
