=====================================
Islander-TSN Interface Specification
=====================================

.. include:: interface/01_overview.rst
.. include:: interface/02_ports.rst
.. include:: interface/03_clocks_resets.rst
.. include:: interface/04_time.rst
.. include:: interface/05_receive.rst
.. include:: interface/06_records.rst
.. include:: interface/07_ordering.rst
.. include:: interface/08_staging.rst
.. include:: interface/09_dma.rst
.. include:: interface/10_registers.rst
.. include:: interface/11_time_registers.rst
.. include:: interface/12_dma_registers.rst
.. include:: interface/13_interrupts.rst
.. include:: interface/14_planned.rst
